// Binary to one-hot decoder

module mcb_decode #(
    parameter integer N       = 128,
    parameter integer INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  wire [INDEX_W-1:0] index,
    output reg  [      N-1:0] onehot
);

  always @* begin : decode
    integer i;
    for (i = 0; i < N; i = i + 1) begin
      onehot[i] = (index == i[INDEX_W-1:0]);
    end
  end

endmodule
