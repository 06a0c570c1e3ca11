// Link transmit credit counter

module mcb_link_tx_credit #(
    parameter integer CREDITS_MAX = 128,
    parameter integer RETURN_W    = 3
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             return_valid,
    input  wire [             RETURN_W-1:0] return_count,
    input  wire                             spend,
    output wire                             available,
    output wire                             overflow,
    output wire [$clog2(CREDITS_MAX+1)-1:0] count
);

  localparam integer CountW = $clog2(CREDITS_MAX + 1);
  localparam [CountW:0] Ceiling = CREDITS_MAX[CountW:0];

  reg  [CountW-1:0] count_q;
  wire [  CountW:0] returned;
  wire [  CountW:0] raised;
  wire              over;
  wire [CountW-1:0] added;
  wire [CountW-1:0] spent;

  // Drop a return that would pass the advertised size
  assign returned = {{(CountW + 1 - RETURN_W) {1'b0}}, return_count};
  assign raised = {1'b0, count_q} + returned;
  assign over = return_valid && (raised > Ceiling);
  assign added = (return_valid && !over) ? returned[CountW-1:0] : {CountW{1'b0}};
  assign spent = {{(CountW - 1) {1'b0}}, spend};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= {CountW{1'b0}};
    end else begin
      count_q <= count_q + added - spent;
    end
  end

  assign available = count_q != {CountW{1'b0}};
  assign overflow = over;
  assign count = count_q;

endmodule
