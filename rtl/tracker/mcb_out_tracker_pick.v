// Tracker registered picker

module mcb_out_tracker_pick #(
    parameter integer N     = 128,
    parameter integer IDX_W = 7
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [    N-1:0] req,
    input  wire             take,
    output reg              pick_valid,
    output reg  [IDX_W-1:0] pick_idx
);

  // Hide the pick being taken so the next cycle offers a different one.
  // A request bit must only clear through take, or the registered pick goes stale.
  reg  [    N-1:0] req_masked;
  wire [    N-1:0] req_lowest = req_masked & ~(req_masked - 1'b1);
  reg  [IDX_W-1:0] lowest_idx;

  always @* begin
    req_masked = req;
    if (take) begin
      req_masked[pick_idx] = 1'b0;
    end
  end

  // Encode the lowest request
  always @* begin : encode
    integer i;
    lowest_idx = {IDX_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      lowest_idx = lowest_idx | (req_lowest[i] ? i[IDX_W-1:0] : {IDX_W{1'b0}});
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid <= 1'b0;
      pick_idx   <= {IDX_W{1'b0}};
    end else begin
      pick_valid <= |req_masked;
      pick_idx   <= lowest_idx;
    end
  end

endmodule
