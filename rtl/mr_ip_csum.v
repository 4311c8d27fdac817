// IPv4 header checksum pipeline
module mr_ip_csum (
    input wire clk,
    input wire rst,

    input wire        s_valid,
    input wire [15:0] s_total_length,
    input wire [31:0] s_src_ip,
    input wire [31:0] s_dst_ip,

    output wire        m_valid,
    output wire [15:0] m_csum
);

  // Sum the constant words once: version and IHL, flags, TTL and protocol
  localparam [16:0] FIXED_WORDS = 17'h0C511;
  localparam integer STAGES = 4;

  reg [STAGES-1:0] valid_reg;
  reg [      16:0] src_sum_reg;
  reg [      16:0] dst_sum_reg;
  reg [      16:0] len_sum_reg;
  reg [      18:0] total_reg;
  reg [      16:0] fold_reg;
  reg [      15:0] csum_reg;

  // Add word pairs
  always @(posedge clk) begin
    src_sum_reg <= {1'b0, s_src_ip[31:16]} + {1'b0, s_src_ip[15:0]};
    dst_sum_reg <= {1'b0, s_dst_ip[31:16]} + {1'b0, s_dst_ip[15:0]};
    len_sum_reg <= {1'b0, s_total_length} + FIXED_WORDS;
  end

  // Add the three partial sums
  always @(posedge clk) begin
    total_reg <= {2'b00, src_sum_reg} + {2'b00, dst_sum_reg} + {2'b00, len_sum_reg};
  end

  // Fold the carries twice and invert
  always @(posedge clk) begin
    fold_reg <= {1'b0, total_reg[15:0]} + {14'd0, total_reg[18:16]};
    csum_reg <= ~(fold_reg[15:0] +{15'd0, fold_reg[16]});
  end

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {STAGES{1'b0}};
    end else begin
      valid_reg <= {valid_reg[STAGES-2:0], s_valid};
    end
  end

  assign m_valid = valid_reg[STAGES-1];
  assign m_csum  = csum_reg;

endmodule
