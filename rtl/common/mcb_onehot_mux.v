// One-hot select

module mcb_onehot_mux #(
    parameter integer N     = 128,
    parameter integer WIDTH = 8
) (
    input  wire [      N-1:0] select,
    input  wire [N*WIDTH-1:0] in_data,
    output reg  [  WIDTH-1:0] out_data
);

  // OR the selected inputs, as at most one select bit is set
  always @* begin : select_or
    integer i;
    out_data = {WIDTH{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      out_data = out_data | (in_data[i*WIDTH+:WIDTH] & {WIDTH{select[i]}});
    end
  end

endmodule
