// TX arbiter class choice and header build assertions
module mr_tx_arb_head_chk #(
    parameter integer NUM_PEERS = 32
) (
    input logic clk,
    input logic rst,

    input logic                 ack_req_valid,
    input logic                 s_resp_valid,
    input logic                 s_resp_ready,
    input logic                 s_req_valid,
    input logic                 s_req_ready,
    input logic [NUM_PEERS-1:0] pending_reg,
    input logic [NUM_PEERS-1:0] ack_busy_reg,
    input logic [          2:0] ack_count_reg,
    input logic [          2:0] resp_count_reg,
    input logic [          2:0] req_count_reg,
    input logic                 ack_any,
    input logic                 ack_room,
    input logic                 resp_room,
    input logic                 choose_ack,
    input logic                 s1_valid_reg,
    input logic [          1:0] s1_type_reg,
    input logic                 s2_valid_reg,
    input logic [          1:0] s2_type_reg,
    input logic                 ack_q_push,
    input logic                 resp_q_push,
    input logic                 req_q_push,
    input logic                 ack_q_s_ready,
    input logic                 resp_q_s_ready,
    input logic                 req_q_s_ready,
    input logic                 ack_q_valid,
    input logic                 resp_q_valid,
    input logic                 req_q_valid,
    input logic [          2:0] ack_q_count,
    input logic [          2:0] resp_q_count,
    input logic [          2:0] req_q_count,
    input logic                 ack_leave,
    input logic                 resp_leave,
    input logic                 req_leave,
    input logic                 take_head
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst || $sampled(rst));

  // Build order: ACK, then RESP, then REQ, each while its class has room
  a_req_priority :
  assert property (s_req_valid && s_req_ready |-> !choose_ack && !(s_resp_valid && resp_room))
  else $error("tx: REQ header built while a RESP or ACK could be");

  a_resp_priority :
  assert property (s_resp_valid && s_resp_ready |-> !choose_ack)
  else $error("tx: RESP header built while an ACK could be");

  a_ack_build :
  assert property (ack_any && ack_room |-> choose_ack)
  else $error("tx: pending ACK with room not built");

  // Class order at every frame boundary
  a_boundary_ack :
  assert property (take_head && !ack_leave |->
                   (pending_reg == '0) && (ack_count_reg == '0) && !ack_req_valid)
  else $error("tx: data frame started while an ACK waited");

  a_boundary_resp :
  assert property (req_leave |-> (resp_count_reg == '0) && !s_resp_valid)
  else $error("tx: REQ frame started while a RESP waited");

  // Class counts cover the build stages and the queues
  a_ack_count :
  assert property (ack_count_reg == ack_q_count + (s1_valid_reg && s1_type_reg == 2'd3) +
                   (s2_valid_reg && s2_type_reg == 2'd3))
  else $error("tx: ACK header count disagrees with the build stages and queue");

  a_resp_count :
  assert property (resp_count_reg == resp_q_count + (s1_valid_reg && s1_type_reg == 2'd2) +
                   (s2_valid_reg && s2_type_reg == 2'd2))
  else $error("tx: RESP header count disagrees with the build stages and queue");

  a_req_count :
  assert property (req_count_reg == req_q_count + (s1_valid_reg && s1_type_reg == 2'd1) +
                   (s2_valid_reg && s2_type_reg == 2'd1))
  else $error("tx: REQ header count disagrees with the build stages and queue");

  a_count_bound :
  assert property (ack_count_reg <= 3'd4 && resp_count_reg <= 3'd4 && req_count_reg <= 3'd4)
  else $error("tx: more headers of a class than its queue holds");

  // One ACK in flight per peer, each marking its peer busy
  a_ack_busy :
  assert property ($countones(ack_busy_reg) == ack_count_reg)
  else $error("tx: busy peers disagree with the ACK headers in flight");

  // Queues: room on push, a head on leave
  a_queue_room :
  assert property ((ack_q_push |-> ack_q_s_ready) and (resp_q_push |-> resp_q_s_ready) and
                   (req_q_push |-> req_q_s_ready))
  else $error("tx: header queue overflow");

  a_leave_head :
  assert property ((ack_leave |-> ack_q_valid || (s2_valid_reg && s2_type_reg == 2'd3)) and
                   (resp_leave |-> resp_q_valid || (s2_valid_reg && s2_type_reg == 2'd2)) and
                   (req_leave |-> req_q_valid || (s2_valid_reg && s2_type_reg == 2'd1)))
  else $error("tx: frame started without its header");

  a_bypass_empty :
  assert property ((s2_valid_reg && s2_type_reg == 2'd3 && ack_q_valid |-> ack_q_push) and
                   (s2_valid_reg && s2_type_reg == 2'd2 && resp_q_valid |-> resp_q_push) and
                   (s2_valid_reg && s2_type_reg == 2'd1 && req_q_valid |-> req_q_push))
  else $error("tx: header passed its queue out of order");
endmodule

bind mr_tx_arb_head mr_tx_arb_head_chk #(.NUM_PEERS(NUM_PEERS)) u_tx_arb_head_chk (.*);
