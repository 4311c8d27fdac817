// Synchronous FIFO
module mr_fifo #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 16,
    parameter integer ADDR_W = 4,
    parameter integer FLOP_MAX_BITS = 4096
) (
    input wire clk,
    input wire rst,

    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,

    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data,

    output wire [ADDR_W:0] count
);

  localparam USE_RAM = (WIDTH * DEPTH > FLOP_MAX_BITS);

  reg [ADDR_W:0] count_reg;

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  assign s_ready = (count_reg != DEPTH[ADDR_W:0]);
  assign count   = count_reg;

  // Total occupancy
  always @(posedge clk) begin
    if (rst) begin
      count_reg <= {(ADDR_W + 1) {1'b0}};
    end else if (push && !pop) begin
      count_reg <= count_reg + 1'b1;
    end else if (pop && !push) begin
      count_reg <= count_reg - 1'b1;
    end
  end

  generate
    if (!USE_RAM) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [ADDR_W-1:0] wr_ptr_reg;
      reg [ADDR_W-1:0] rd_ptr_reg;

      assign m_valid = (count_reg != {(ADDR_W + 1) {1'b0}});
      assign m_data  = mem[rd_ptr_reg];

      // Storage
      always @(posedge clk) begin
        if (push) mem[wr_ptr_reg] <= s_data;
      end

      // Pointers
      always @(posedge clk) begin
        if (rst) begin
          wr_ptr_reg <= {ADDR_W{1'b0}};
          rd_ptr_reg <= {ADDR_W{1'b0}};
        end else begin
          if (push) wr_ptr_reg <= wr_ptr_reg + 1'b1;
          if (pop) rd_ptr_reg <= rd_ptr_reg + 1'b1;
        end
      end
    end else begin : g_ram
      // Large FIFOs keep their entries in a RAM with a registered read. The
      // fetch is decided from registered state only, so the consumer's ready
      // never reaches the RAM, and fetched words land in a three-entry output
      // queue whose head is the output register. Three entries cover the
      // fetch in flight, so a word leaves every cycle. A push into an empty
      // FIFO goes straight to the queue.
      localparam [2:0] OUT_DEPTH = 3'd3;

      reg [ADDR_W-1:0] wr_ptr_reg;
      reg [ADDR_W-1:0] rd_ptr_reg;
      reg [ADDR_W:0] stored_reg;
      reg fetch_reg;
      reg [WIDTH-1:0] out_data_reg[0:2];
      reg [1:0] out_count_reg;
      wire [WIDTH-1:0] ram_data;

      // Fetch while the queue has room beside the word in flight
      wire [2:0] out_filled = {1'b0, out_count_reg} + {2'b00, fetch_reg};
      wire fetch = (stored_reg != {(ADDR_W + 1) {1'b0}}) && (out_filled < OUT_DEPTH);

      // Route a push to the queue while the RAM holds nothing older
      wire direct = push && (stored_reg == {(ADDR_W + 1) {1'b0}}) && (out_filled < OUT_DEPTH);
      wire ram_push = push && !direct;

      // Place the arriving word, then the direct push, behind the kept ones
      wire [1:0] fill_pos = out_count_reg - {1'b0, pop};
      wire [1:0] direct_pos = fill_pos + {1'b0, fetch_reg};

      assign m_valid = (out_count_reg != 2'd0);
      assign m_data  = out_data_reg[0];

      mr_ram_1r1w #(
          .WIDTH (WIDTH),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) u_ram (
          .clk(clk),
          .wr_en(ram_push),
          .wr_addr(wr_ptr_reg),
          .wr_data(s_data),
          .rd_en(fetch),
          .rd_addr(rd_ptr_reg),
          .rd_data(ram_data)
      );

      // RAM pointers and fetch
      always @(posedge clk) begin
        if (rst) begin
          wr_ptr_reg <= {ADDR_W{1'b0}};
          rd_ptr_reg <= {ADDR_W{1'b0}};
          stored_reg <= {(ADDR_W + 1) {1'b0}};
          fetch_reg  <= 1'b0;
        end else begin
          if (ram_push) wr_ptr_reg <= wr_ptr_reg + 1'b1;
          if (fetch) rd_ptr_reg <= rd_ptr_reg + 1'b1;
          if (ram_push && !fetch) stored_reg <= stored_reg + 1'b1;
          else if (fetch && !ram_push) stored_reg <= stored_reg - 1'b1;
          fetch_reg <= fetch;
        end
      end

      // Shift the queue on a pop and fill behind the kept entries
      always @(posedge clk) begin
        if (fetch_reg && (fill_pos == 2'd0)) out_data_reg[0] <= ram_data;
        else if (direct && (direct_pos == 2'd0)) out_data_reg[0] <= s_data;
        else if (pop) out_data_reg[0] <= out_data_reg[1];

        if (fetch_reg && (fill_pos == 2'd1)) out_data_reg[1] <= ram_data;
        else if (direct && (direct_pos == 2'd1)) out_data_reg[1] <= s_data;
        else if (pop) out_data_reg[1] <= out_data_reg[2];

        if (fetch_reg && (fill_pos == 2'd2)) out_data_reg[2] <= ram_data;
        else if (direct && (direct_pos == 2'd2)) out_data_reg[2] <= s_data;
      end

      always @(posedge clk) begin
        if (rst) begin
          out_count_reg <= 2'd0;
        end else begin
          out_count_reg <= out_count_reg + {1'b0, fetch_reg} + {1'b0, direct} - {1'b0, pop};
        end
      end
    end
  endgenerate

endmodule
