// Round-robin arbiter

module mcb_rr_arb #(
    parameter integer N = 4
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [N-1:0] req,
    input  wire         advance,
    output wire [N-1:0] grant
);

  // Requesters at or above the pointer win before those below it
  reg  [N-1:0] mask_q;
  wire [N-1:0] req_masked = req & mask_q;
  wire [N-1:0] grant_masked = req_masked & ~(req_masked - 1'b1);
  wire [N-1:0] grant_plain = req & ~(req - 1'b1);

  assign grant = (req_masked != {N{1'b0}}) ? grant_masked : grant_plain;

  // Move the pointer past the winner
  wire [N-1:0] grant_and_below = grant | (grant - 1'b1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= {N{1'b1}};
    end else if (advance && (grant != {N{1'b0}})) begin
      mask_q <= ~grant_and_below;
    end
  end

endmodule
