// Inbound proxy request pick

module mcb_in_proxy_pick #(
    parameter integer N = 128
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire [        N-1:0] request,
    input  wire                 advance,
    output wire                 load,
    output reg  [$clog2(N)-1:0] load_index,
    output reg                  pick_valid,
    output reg  [$clog2(N)-1:0] pick_index
);

  localparam integer IndexW = $clog2(N);

  integer i;

  // Find the lowest requester
  always @(*) begin
    load_index = {IndexW{1'b0}};
    for (i = N - 1; i >= 0; i = i - 1) begin
      if (request[i]) begin
        load_index = i[IndexW-1:0];
      end
    end
  end

  // Refill the pick register when it is empty or being taken
  assign load = (!pick_valid || advance) && (request != {N{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid <= 1'b0;
      pick_index <= {IndexW{1'b0}};
    end else if (!pick_valid || advance) begin
      pick_valid <= load;
      if (load) begin
        pick_index <= load_index;
      end
    end
  end

endmodule
