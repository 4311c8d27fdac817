// Responder of one lane
module mr_responder #(
    parameter integer DATA_W = 512,
    parameter integer NUM_PEERS = 32,
    parameter integer SLOT_W = 10
) (
    input wire clk,
    input wire rst,

    // Accepted REQ frames
    input  wire              s_req_valid,
    output wire              s_req_ready,
    input  wire [       7:0] s_req_src,
    input  wire [      23:0] s_req_psn,
    input  wire [       6:0] s_req_records,
    input  wire [      12:0] s_req_bytes,
    input  wire              s_req_dup,
    input  wire              s_req_body_valid,
    output wire              s_req_body_ready,
    input  wire [DATA_W-1:0] s_req_body_data,
    input  wire              s_req_body_last,

    // Memory write client for PUT data
    output wire                m_wr_awvalid,
    input  wire                m_wr_awready,
    output wire [        63:0] m_wr_awaddr,
    output wire [         7:0] m_wr_awlen,
    output wire [         7:0] m_wr_awid,
    output wire                m_wr_wvalid,
    input  wire                m_wr_wready,
    output wire [  DATA_W-1:0] m_wr_wdata,
    output wire [DATA_W/8-1:0] m_wr_wstrb,
    output wire                m_wr_wlast,
    input  wire                m_wr_bvalid,
    output wire                m_wr_bready,
    input  wire [         7:0] m_wr_bid,
    input  wire [         1:0] m_wr_bresp,

    // Frame completion
    output wire        cmp_valid,
    output wire [ 7:0] cmp_src,
    output wire [23:0] cmp_psn,
    output wire        ack_req_valid,
    output wire [ 7:0] ack_req_peer,

    // Response descriptors, then the RESP job at completion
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
    output wire              m_job_valid,
    input  wire              m_job_ready,
    output wire [       7:0] m_job_peer,
    output wire [      23:0] m_job_psn,
    output wire [       6:0] m_job_records,
    output wire              m_job_dup,

    // Atomics to execute, and the frames still waiting on one
    output wire        m_atom_valid,
    input  wire        m_atom_ready,
    output wire [ 4:0] m_atom_tag,
    output wire [ 7:0] m_atom_src,
    output wire        m_atom_cas,
    output wire [15:0] m_atom_aseq,
    output wire [63:0] m_atom_raddr,
    output wire [63:0] m_atom_operand_a,
    output wire [63:0] m_atom_operand_b,
    input  wire [31:0] atom_frame_busy,

    output wire [NUM_PEERS-1:0] peer_req_busy,
    output wire                 responder_idle,
    output wire                 cnt_dup_no_space
);
  `include "mr_defs.vh"

  // Frame tags and descriptor counts
  localparam integer TAG_W = 5;
  localparam integer DCNT_W = 13;

  // Frames of one peer inside the responder, at most one a tag and four jobs
  localparam integer FCNT_W = TAG_W + 2;
  localparam integer PEER_W = $clog2(NUM_PEERS);

  // Record walker
  wire              data_valid;
  wire              data_ready;
  wire [DATA_W-1:0] data_beat;
  wire              cmd_valid;
  wire              cmd_ready;
  wire              cmd_close;
  wire              cmd_put;
  wire [ TAG_W-1:0] cmd_tag;
  wire [      63:0] cmd_raddr;
  wire [      11:0] cmd_lenm1;
  wire              walk_desc_valid;
  wire              walk_desc_ready;
  wire [       7:0] walk_desc_src;
  wire              walk_desc_dup;
  wire [       3:0] walk_desc_opcode;
  wire [SLOT_W-1:0] walk_desc_slot;
  wire [      15:0] walk_desc_aseq;
  wire [      63:0] walk_desc_raddr;
  wire [      12:0] walk_desc_length;
  wire [      15:0] walk_desc_rkey;
  wire              frm_valid;
  wire              frm_ready;
  wire [ TAG_W-1:0] frm_tag;
  wire [       7:0] frm_src;
  wire [      23:0] frm_psn;
  wire              frm_dup;
  wire [       6:0] frm_gets;
  wire              frame_complete;
  wire              walk_idle;

  mr_req_walk #(
      .DATA_W(DATA_W),
      .SLOT_W(SLOT_W),
      .TAG_W (TAG_W)
  ) u_walk (
      .clk(clk),
      .rst(rst),
      .s_req_valid(s_req_valid),
      .s_req_ready(s_req_ready),
      .s_req_src(s_req_src),
      .s_req_psn(s_req_psn),
      .s_req_records(s_req_records),
      .s_req_dup(s_req_dup),
      .s_req_body_valid(s_req_body_valid),
      .s_req_body_ready(s_req_body_ready),
      .s_req_body_data(s_req_body_data),
      .s_req_body_last(s_req_body_last),
      .m_data_valid(data_valid),
      .m_data_ready(data_ready),
      .m_data_beat(data_beat),
      .m_cmd_valid(cmd_valid),
      .m_cmd_ready(cmd_ready),
      .m_cmd_close(cmd_close),
      .m_cmd_put(cmd_put),
      .m_cmd_tag(cmd_tag),
      .m_cmd_raddr(cmd_raddr),
      .m_cmd_lenm1(cmd_lenm1),
      .m_desc_valid(walk_desc_valid),
      .m_desc_ready(walk_desc_ready),
      .m_desc_src(walk_desc_src),
      .m_desc_dup(walk_desc_dup),
      .m_desc_opcode(walk_desc_opcode),
      .m_desc_slot(walk_desc_slot),
      .m_desc_aseq(walk_desc_aseq),
      .m_desc_raddr(walk_desc_raddr),
      .m_desc_length(walk_desc_length),
      .m_desc_rkey(walk_desc_rkey),
      .m_atom_valid(m_atom_valid),
      .m_atom_ready(m_atom_ready),
      .m_atom_tag(m_atom_tag),
      .m_atom_src(m_atom_src),
      .m_atom_cas(m_atom_cas),
      .m_atom_aseq(m_atom_aseq),
      .m_atom_raddr(m_atom_raddr),
      .m_atom_operand_a(m_atom_operand_a),
      .m_atom_operand_b(m_atom_operand_b),
      .m_frm_valid(frm_valid),
      .m_frm_ready(frm_ready),
      .m_frm_tag(frm_tag),
      .m_frm_src(frm_src),
      .m_frm_psn(frm_psn),
      .m_frm_dup(frm_dup),
      .m_frm_gets(frm_gets),
      .frame_complete(frame_complete),
      .walk_idle(walk_idle)
  );

  // PUT writes
  wire [TAG_W-1:0] head_tag;
  wire             head_written;
  wire             put_idle;

  mr_put_write #(
      .DATA_W(DATA_W),
      .TAG_W (TAG_W)
  ) u_put (
      .clk(clk),
      .rst(rst),
      .s_data_valid(data_valid),
      .s_data_ready(data_ready),
      .s_data_beat(data_beat),
      .s_cmd_valid(cmd_valid),
      .s_cmd_ready(cmd_ready),
      .s_cmd_close(cmd_close),
      .s_cmd_put(cmd_put),
      .s_cmd_tag(cmd_tag),
      .s_cmd_raddr(cmd_raddr),
      .s_cmd_lenm1(cmd_lenm1),
      .m_wr_awvalid(m_wr_awvalid),
      .m_wr_awready(m_wr_awready),
      .m_wr_awaddr(m_wr_awaddr),
      .m_wr_awlen(m_wr_awlen),
      .m_wr_awid(m_wr_awid),
      .m_wr_wvalid(m_wr_wvalid),
      .m_wr_wready(m_wr_wready),
      .m_wr_wdata(m_wr_wdata),
      .m_wr_wstrb(m_wr_wstrb),
      .m_wr_wlast(m_wr_wlast),
      .m_wr_bvalid(m_wr_bvalid),
      .m_wr_bready(m_wr_bready),
      .m_wr_bid(m_wr_bid),
      .m_wr_bresp(m_wr_bresp),
      .head_tag(head_tag),
      .frame_complete(frame_complete),
      .head_written(head_written),
      .put_idle(put_idle)
  );

  // GET descriptors
  wire [DCNT_W-1:0] desc_mark;
  wire [DCNT_W-1:0] head_mark;
  wire              descs_out;

  mr_get_desc #(
      .SLOT_W(SLOT_W),
      .DCNT_W(DCNT_W)
  ) u_desc (
      .clk(clk),
      .rst(rst),
      .s_desc_valid(walk_desc_valid),
      .s_desc_ready(walk_desc_ready),
      .s_desc_src(walk_desc_src),
      .s_desc_dup(walk_desc_dup),
      .s_desc_opcode(walk_desc_opcode),
      .s_desc_slot(walk_desc_slot),
      .s_desc_aseq(walk_desc_aseq),
      .s_desc_raddr(walk_desc_raddr),
      .s_desc_length(walk_desc_length),
      .s_desc_rkey(walk_desc_rkey),
      .m_desc_valid(m_desc_valid),
      .m_desc_ready(m_desc_ready),
      .m_desc_src(m_desc_src),
      .m_desc_dup(m_desc_dup),
      .m_desc_opcode(m_desc_opcode),
      .m_desc_slot(m_desc_slot),
      .m_desc_aseq(m_desc_aseq),
      .m_desc_raddr(m_desc_raddr),
      .m_desc_length(m_desc_length),
      .m_desc_rkey(m_desc_rkey),
      .push_mark(desc_mark),
      .head_mark(head_mark),
      .descs_out(descs_out)
  );

  // A frame is written once its PUTs have their B responses and its atomics are done
  wire head_done = head_written && !atom_frame_busy[head_tag];

  // Frame completion
  mr_req_complete #(
      .TAG_W (TAG_W),
      .DCNT_W(DCNT_W)
  ) u_complete (
      .clk(clk),
      .rst(rst),
      .s_frm_valid(frm_valid),
      .s_frm_ready(frm_ready),
      .s_frm_tag(frm_tag),
      .s_frm_src(frm_src),
      .s_frm_psn(frm_psn),
      .s_frm_dup(frm_dup),
      .s_frm_gets(frm_gets),
      .s_frm_mark(desc_mark),
      .head_tag(head_tag),
      .head_written(head_done),
      .head_mark(head_mark),
      .descs_out(descs_out),
      .frame_complete(frame_complete),
      .cmp_valid(cmp_valid),
      .cmp_src(cmp_src),
      .cmp_psn(cmp_psn),
      .ack_req_valid(ack_req_valid),
      .ack_req_peer(ack_req_peer),
      .m_job_valid(m_job_valid),
      .m_job_ready(m_job_ready),
      .m_job_peer(m_job_peer),
      .m_job_psn(m_job_psn),
      .m_job_records(m_job_records),
      .m_job_dup(m_job_dup)
  );

  // Count each peer's frames from the request port until their RESP job leaves for the builder,
  // or until the ACK request of a frame without one. A duplicate holds no receive window entry,
  // and its job may hold no stored descriptor, so only this count keeps its peer from reopening
  // under it.
  localparam [NUM_PEERS-1:0] PEER_ONE = {{(NUM_PEERS - 1) {1'b0}}, 1'b1};
  wire req_join = s_req_valid && s_req_ready;
  wire job_leave = m_job_valid && m_job_ready;
  wire [NUM_PEERS-1:0] join_hot = req_join ? PEER_ONE << s_req_src[PEER_W-1:0] : {NUM_PEERS{1'b0}};
  wire [NUM_PEERS-1:0] ack_hot = ack_req_valid ? PEER_ONE << ack_req_peer[PEER_W-1:0] :
      {NUM_PEERS{1'b0}};
  wire [NUM_PEERS-1:0] job_hot = job_leave ? PEER_ONE << m_job_peer[PEER_W-1:0] : {NUM_PEERS{1'b0}};
  reg [NUM_PEERS*FCNT_W-1:0] frame_count_reg;
  reg [NUM_PEERS-1:0] req_busy_reg;
  integer n;

  always @(posedge clk) begin
    if (rst) begin
      frame_count_reg <= {(NUM_PEERS * FCNT_W) {1'b0}};
    end else begin
      for (n = 0; n < NUM_PEERS; n = n + 1) begin
        frame_count_reg[n*FCNT_W+:FCNT_W] <= frame_count_reg[n*FCNT_W+:FCNT_W] +
            {{(FCNT_W - 1) {1'b0}}, join_hot[n]} - {{(FCNT_W - 1) {1'b0}}, ack_hot[n]} -
            {{(FCNT_W - 1) {1'b0}}, job_hot[n]};
      end
    end
  end

  // Register the busy vector, because the register file reads it in another unit. A frame
  // offered on the request port counts too, because a duplicate is classified before it is
  // offered and holds nothing else while the walker is stalled.
  wire [NUM_PEERS-1:0] offer_hot = s_req_valid ? PEER_ONE << s_req_src[PEER_W-1:0] :
      {NUM_PEERS{1'b0}};

  always @(posedge clk) begin
    if (rst) begin
      req_busy_reg <= {NUM_PEERS{1'b0}};
    end else begin
      for (n = 0; n < NUM_PEERS; n = n + 1) begin
        req_busy_reg[n] <= (frame_count_reg[n*FCNT_W+:FCNT_W] != {FCNT_W{1'b0}}) || offer_hot[n];
      end
    end
  end

  assign peer_req_busy = req_busy_reg;

  assign cnt_dup_no_space = 1'b0;

  assign responder_idle = walk_idle && put_idle && !m_desc_valid && !m_job_valid && !cmp_valid;

  // Status fields that this release leaves unused
  wire unused_ok = &{1'b0, s_req_bytes, s_req_src[7:PEER_W], ack_req_peer[7:PEER_W],
                     m_job_peer[7:PEER_W], 1'b0};

endmodule
