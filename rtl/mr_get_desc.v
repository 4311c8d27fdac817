// Response descriptor queue of the responder
module mr_get_desc #(
    parameter integer SLOT_W = 10,
    parameter integer DCNT_W = 13
) (
    input wire clk,
    input wire rst,

    // Descriptors from the walker
    input  wire              s_desc_valid,
    output wire              s_desc_ready,
    input  wire [       7:0] s_desc_src,
    input  wire              s_desc_dup,
    input  wire [       3:0] s_desc_opcode,
    input  wire [SLOT_W-1:0] s_desc_slot,
    input  wire [      15:0] s_desc_aseq,
    input  wire [      63:0] s_desc_raddr,
    input  wire [      12:0] s_desc_length,
    input  wire [      15:0] s_desc_rkey,

    // Descriptors to the RESP builder
    output wire              m_desc_valid,
    input  wire              m_desc_ready,
    output wire [       7:0] m_desc_src,
    output wire              m_desc_dup,
    output wire [       3:0] m_desc_opcode,
    output wire [SLOT_W-1:0] m_desc_slot,
    output wire [      15:0] m_desc_aseq,
    output wire [      63:0] m_desc_raddr,
    output wire [      12:0] m_desc_length,
    output wire [      15:0] m_desc_rkey,

    // Count of descriptors pushed, including this cycle's
    output wire [DCNT_W-1:0] push_mark,

    // Whether every descriptor up to a mark has left
    input  wire [DCNT_W-1:0] head_mark,
    output wire              descs_out
);
  `include "mr_defs.vh"

  localparam integer DESC_W = 8 + 1 + 4 + SLOT_W + MR_ASEQ_W + MR_ADDR_W + MR_LEN_W + MR_KEY_W;

  // Descriptor queue
  wire              desc_push = s_desc_valid && s_desc_ready;
  wire              desc_out_valid;
  wire [DESC_W-1:0] desc_head;
  wire [       4:0] desc_count;
  wire              desc_pop = desc_out_valid && m_desc_ready;

  mr_fifo #(
      .WIDTH (DESC_W),
      .DEPTH (16),
      .ADDR_W(4)
  ) u_desc_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(s_desc_valid),
      .s_ready(s_desc_ready),
      .s_data({
        s_desc_src,
        s_desc_dup,
        s_desc_opcode,
        s_desc_slot,
        s_desc_aseq,
        s_desc_raddr,
        s_desc_length,
        s_desc_rkey
      }),
      .m_valid(desc_out_valid),
      .m_ready(m_desc_ready),
      .m_data(desc_head),
      .count(desc_count)
  );

  assign {m_desc_src, m_desc_dup, m_desc_opcode, m_desc_slot, m_desc_aseq, m_desc_raddr,
          m_desc_length, m_desc_rkey} = desc_head;
  assign m_desc_valid = desc_out_valid;

  // Count pushes and pops
  reg [DCNT_W-1:0] desc_push_cnt_reg;
  reg [DCNT_W-1:0] desc_pop_cnt_reg;

  always @(posedge clk) begin
    if (rst) begin
      desc_push_cnt_reg <= {DCNT_W{1'b0}};
      desc_pop_cnt_reg  <= {DCNT_W{1'b0}};
    end else begin
      if (desc_pop) desc_pop_cnt_reg <= desc_pop_cnt_reg + 1'b1;
      if (desc_push) desc_push_cnt_reg <= desc_push_cnt_reg + 1'b1;
    end
  end

  assign push_mark = desc_push_cnt_reg + {{(DCNT_W - 1) {1'b0}}, desc_push};

  // Compare the pop count with the mark, modulo the counter width
  wire [DCNT_W-1:0] desc_behind = desc_pop_cnt_reg - head_mark;
  assign descs_out = !desc_behind[DCNT_W-1];

  wire unused_ok = &{1'b0, desc_count, 1'b0};

endmodule
