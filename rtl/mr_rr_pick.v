// Round-robin request picker
module mr_rr_pick #(
    parameter integer N = 4,
    parameter integer INDEX_W = 2
) (
    input wire clk,
    input wire rst,

    input  wire [      N-1:0] req,
    input  wire               advance,
    output wire               grant_valid,
    output wire [INDEX_W-1:0] grant_index,
    output wire [      N-1:0] grant_onehot
);

  reg     [      N-1:0] above_reg;
  reg     [      N-1:0] above_next;
  reg     [INDEX_W-1:0] first_masked;
  reg     [INDEX_W-1:0] first_any;
  reg     [      N-1:0] onehot;
  wire    [      N-1:0] masked = req & above_reg;
  wire                  masked_any = |masked;
  wire    [INDEX_W-1:0] pick = masked_any ? first_masked : first_any;
  integer               i;

  // Find the lowest request, above the last grant first
  always @(*) begin
    first_masked = {INDEX_W{1'b0}};
    first_any = {INDEX_W{1'b0}};
    for (i = N - 1; i >= 0; i = i - 1) begin
      if (masked[i]) first_masked = i[INDEX_W-1:0];
      if (req[i]) first_any = i[INDEX_W-1:0];
    end
  end

  // Decode the grant and the next mask
  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      onehot[i] = (pick == i[INDEX_W-1:0]) && req[i];
      above_next[i] = (i[INDEX_W-1:0] > pick);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      above_reg <= {N{1'b0}};
    end else if (advance && grant_valid) begin
      above_reg <= above_next;
    end
  end

  assign grant_valid  = |req;
  assign grant_index  = pick;
  assign grant_onehot = onehot;

endmodule
