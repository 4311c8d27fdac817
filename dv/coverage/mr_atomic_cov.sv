// Atomic lock cover points
module mr_atomic_cov #(
    parameter int CTX_W = 3
) (
    input logic                  clk,
    input logic                  rst,
    input logic                  issue,
    input logic                  head_granted,
    input logic [(1<<CTX_W)-1:0] grant_hot,
    input logic [(1<<CTX_W)-1:0] waiting,
    input logic                  free_any
);

  // Head taken into a wait for its lock
  c_atomic_waits :
  cover property (@(posedge clk) disable iff (rst) issue && !head_granted);

  // Head granted at once while another atomic waits
  c_atomic_passes_waiter :
  cover property (@(posedge clk) disable iff (rst) issue && head_granted && waiting != '0);

  // Waiter granted on a release
  c_atomic_waiter_granted :
  cover property (@(posedge clk) disable iff (rst) grant_hot != '0);

  // Every context held, with waiters among them
  c_atomic_all_held :
  cover property (@(posedge clk) disable iff (rst) !free_any && waiting != '0);

endmodule

bind mr_atomic mr_atomic_cov #(
    .CTX_W(CTX_W)
) u_atomic_cov (
    .clk(clk),
    .rst(rst),
    .issue(issue),
    .head_granted(head_granted),
    .grant_hot(grant_hot),
    .waiting(wait_hot),
    .free_any(free_any)
);
