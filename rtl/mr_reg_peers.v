// Peer table registers
module mr_reg_peers #(
    parameter integer NUM_PEERS = 32,
    parameter integer PEER_W = 5
) (
    input wire clk,
    input wire rst,

    // Register write to an entry, applied in this cycle
    input wire              wr_valid,
    input wire [PEER_W-1:0] wr_index,
    input wire [       6:0] wr_full,
    input wire [       3:0] wr_word,
    input wire [      31:0] wr_data,
    input wire [       3:0] wr_strb,

    // Register read: the address RAM in the accept cycle, the state a cycle later
    input  wire              rd_ram_en,
    input  wire [PEER_W-1:0] rd_ram_index,
    output wire [      79:0] rd_addr_data,
    input  wire [PEER_W-1:0] rd_index,
    output wire [      31:0] rd_state_data,

    output wire [  NUM_PEERS-1:0] peer_up,
    output wire [2*NUM_PEERS-1:0] peer_state,
    output wire [8*NUM_PEERS-1:0] peer_epoch,
    output wire                   peer_open_valid,
    output wire [            7:0] peer_open_index,
    output wire                   peer_down_valid,
    output wire [            7:0] peer_down_index,
    input  wire                   hw_down_valid,
    input  wire [            7:0] hw_down_index,
    input  wire [  NUM_PEERS-1:0] peer_busy,
    // Indexes above the peer count are never presented
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [            7:0] peer_addr_index,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [           47:0] peer_addr_mac,
    output wire [           31:0] peer_addr_ip,
    output wire                   hw_down_taken
);
  `include "mr_defs.vh"

  localparam [8:0] PEER_LIMIT = NUM_PEERS[8:0];
  localparam [PEER_W-1:0] LAST_PEER = NUM_PEERS[PEER_W-1:0] - 1'b1;

  // Address RAM byte lanes: MAC in bytes 0-5, IP in bytes 6-9
  localparam integer ADDR_RAM_W = 80;

  integer i;
  genvar k;

  wire wr_state = wr_valid && (wr_word == MR_PEER_STATE_WORD);

  // Peer state and epoch
  reg [1:0] peer_state_reg[0:NUM_PEERS-1];
  reg [7:0] peer_epoch_reg[0:NUM_PEERS-1];
  reg peer_pending_reg[0:NUM_PEERS-1];
  reg [1:0] peer_pending_state_reg[0:NUM_PEERS-1];
  reg [7:0] peer_pending_epoch_reg[0:NUM_PEERS-1];
  reg [PEER_W-1:0] scan_reg;
  reg open_valid_reg;
  reg [7:0] open_index_reg;
  reg down_valid_reg;
  reg [7:0] down_index_reg;

  wire hw_down_hit = hw_down_valid && ({1'b0, hw_down_index} < PEER_LIMIT) &&
      (peer_state_reg[hw_down_index[PEER_W-1:0]] == MR_PEER_UP);
  wire [PEER_W-1:0] hw_down_peer = hw_down_index[PEER_W-1:0];

  // Requested state and epoch, unwritten bytes keep the current value
  wire [1:0] wr_cur_state = peer_state_reg[wr_index];
  wire [1:0] wr_req_state = wr_strb[0] ? wr_data[1:0] : wr_cur_state;
  wire [7:0] wr_req_epoch = wr_strb[1] ? wr_data[15:8] : peer_epoch_reg[wr_index];
  wire wr_open = wr_state && (wr_cur_state == MR_PEER_DISABLED) && (wr_req_state == MR_PEER_UP);
  wire wr_down = wr_state && (wr_cur_state == MR_PEER_UP) &&
      ((wr_req_state == MR_PEER_DOWN) || (wr_req_state == MR_PEER_DISABLED));
  wire wr_leave = wr_state && (wr_cur_state == MR_PEER_DOWN) &&
      ((wr_req_state == MR_PEER_UP) || (wr_req_state == MR_PEER_DISABLED));

  // Register the busy bits as they arrive from the lanes, so that no lane
  // register reaches the peer state through the scan mux. A request to leave
  // DOWN then completes a cycle after its peer falls quiet.
  reg [NUM_PEERS-1:0] peer_busy_reg;

  always @(posedge clk) begin
    if (rst) peer_busy_reg <= {NUM_PEERS{1'b1}};
    else peer_busy_reg <= peer_busy;
  end

  // Complete one pending request a cycle, found by a rotating scan
  wire scan_fire = !hw_down_hit && !wr_open && !wr_down && !wr_leave &&
      peer_pending_reg[scan_reg] && !peer_busy_reg[scan_reg];

  always @(posedge clk) begin
    if (rst) begin
      scan_reg <= {PEER_W{1'b0}};
      open_valid_reg <= 1'b0;
      open_index_reg <= 8'd0;
      down_valid_reg <= 1'b0;
      down_index_reg <= 8'd0;
      for (i = 0; i < NUM_PEERS; i = i + 1) begin
        peer_state_reg[i] <= MR_PEER_DISABLED;
        peer_epoch_reg[i] <= 8'd0;
        peer_pending_reg[i] <= 1'b0;
        peer_pending_state_reg[i] <= MR_PEER_DISABLED;
        peer_pending_epoch_reg[i] <= 8'd0;
      end
    end else begin
      scan_reg <= (scan_reg == LAST_PEER) ? {PEER_W{1'b0}} : scan_reg + 1'b1;
      open_valid_reg <= 1'b0;
      down_valid_reg <= 1'b0;

      if (hw_down_hit) begin
        peer_state_reg[hw_down_peer] <= MR_PEER_DOWN;
        down_valid_reg <= 1'b1;
        down_index_reg <= hw_down_index;
      end else if (wr_open) begin
        peer_state_reg[wr_index] <= MR_PEER_UP;
        peer_epoch_reg[wr_index] <= wr_req_epoch;
        open_valid_reg <= 1'b1;
        open_index_reg <= {1'b0, wr_full};
      end else if (wr_down) begin
        peer_state_reg[wr_index] <= MR_PEER_DOWN;
        down_valid_reg <= 1'b1;
        down_index_reg <= {1'b0, wr_full};
      end else if (wr_leave) begin
        peer_pending_reg[wr_index] <= 1'b1;
        peer_pending_state_reg[wr_index] <= wr_req_state;
        peer_pending_epoch_reg[wr_index] <= wr_req_epoch;
      end else if (scan_fire) begin
        peer_pending_reg[scan_reg] <= 1'b0;
        peer_state_reg[scan_reg]   <= peer_pending_state_reg[scan_reg];
        if (peer_pending_state_reg[scan_reg] == MR_PEER_UP) begin
          peer_epoch_reg[scan_reg] <= peer_pending_epoch_reg[scan_reg];
          open_valid_reg <= 1'b1;
          open_index_reg <= {{(8 - PEER_W) {1'b0}}, scan_reg};
        end
      end
    end
  end

  assign hw_down_taken   = hw_down_hit;
  assign peer_open_valid = open_valid_reg;
  assign peer_open_index = open_index_reg;
  assign peer_down_valid = down_valid_reg;
  assign peer_down_index = down_index_reg;

  generate
    for (k = 0; k < NUM_PEERS; k = k + 1) begin : g_peer
      assign peer_up[k] = (peer_state_reg[k] == MR_PEER_UP);
      assign peer_state[k*2+:2] = peer_state_reg[k];
      assign peer_epoch[k*8+:8] = peer_epoch_reg[k];
    end
  endgenerate

  // Peer MAC and IP, one copy for the datapath and one for register reads
  reg  [ADDR_RAM_W-1:0] addr_wr_data;
  reg  [           9:0] addr_wr_be;
  wire                  addr_wr_en = wr_valid && (wr_word != MR_PEER_STATE_WORD);
  wire [ADDR_RAM_W-1:0] addr_rd_data;

  always @(*) begin
    addr_wr_data = {ADDR_RAM_W{1'b0}};
    addr_wr_be   = 10'd0;
    case (wr_word)
      MR_PEER_MAC_LO_WORD: begin
        addr_wr_data[31:0] = wr_data;
        addr_wr_be[3:0] = wr_strb;
      end
      MR_PEER_MAC_HI_WORD: begin
        addr_wr_data[47:32] = wr_data[15:0];
        addr_wr_be[5:4] = wr_strb[1:0];
      end
      MR_PEER_IP_WORD: begin
        addr_wr_data[79:48] = wr_data;
        addr_wr_be[9:6] = wr_strb;
      end
      default: ;
    endcase
  end

  mr_ram_1r1w_be #(
      .WIDTH (ADDR_RAM_W),
      .DEPTH (NUM_PEERS),
      .ADDR_W(PEER_W)
  ) u_peer_addr (
      .clk(clk),
      .wr_en(addr_wr_en),
      .wr_addr(wr_index),
      .wr_data(addr_wr_data),
      .wr_be(addr_wr_be),
      .rd_en(1'b1),
      .rd_addr(peer_addr_index[PEER_W-1:0]),
      .rd_data(addr_rd_data)
  );

  assign peer_addr_mac = addr_rd_data[47:0];
  assign peer_addr_ip  = addr_rd_data[79:48];

  mr_ram_1r1w_be #(
      .WIDTH (ADDR_RAM_W),
      .DEPTH (NUM_PEERS),
      .ADDR_W(PEER_W)
  ) u_peer_addr_axil (
      .clk(clk),
      .wr_en(addr_wr_en),
      .wr_addr(wr_index),
      .wr_data(addr_wr_data),
      .wr_be(addr_wr_be),
      .rd_en(rd_ram_en),
      .rd_addr(rd_ram_index),
      .rd_data(rd_addr_data)
  );


  assign rd_state_data = {16'd0, peer_epoch_reg[rd_index], 6'd0, peer_state_reg[rd_index]};

endmodule
