// Link transmit snoop order

module mcb_link_tx_order #(
    parameter integer DEPTH = 4
) (
    input wire clk,
    input wire rst_n,

    // RSP queue
    input wire [$clog2(DEPTH):0] rsp_count,
    input wire                   rsp_enter,
    input wire                   rsp_leave,

    // SNP queue
    input wire [$clog2(DEPTH):0] snp_count,
    input wire                   snp_push,
    input wire                   snp_pop,

    // Earlier RSP messages still queued ahead of the SNP head
    output wire [$clog2(DEPTH):0] snp_head_wait
);

  localparam integer CountW = $clog2(DEPTH) + 1;

  // Wait counts by age, oldest SNP entry first
  reg  [DEPTH*CountW-1:0] wait_q;
  reg  [DEPTH*CountW-1:0] wait_next;
  wire [      CountW-1:0] rsp_ahead;
  wire [      CountW-1:0] push_wait;
  wire [      CountW-1:0] push_index;
  wire [      CountW-1:0] leave_step;

  // Count an RSP message entering with the snoop as earlier
  assign rsp_ahead  = rsp_count + {{(CountW - 1) {1'b0}}, rsp_enter};
  assign leave_step = {{(CountW - 1) {1'b0}}, rsp_leave};
  assign push_wait  = rsp_ahead - leave_step;
  assign push_index = snp_count - {{(CountW - 1) {1'b0}}, snp_pop};

  // Shift out the popped entry, count down leaving RSPs, and write the pushed entry
  integer entry;
  reg [CountW-1:0] kept;
  always @(*) begin
    wait_next = {(DEPTH * CountW) {1'b0}};
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      if (snp_pop) begin
        kept = (entry + 1 < DEPTH) ? wait_q[((entry+1)%DEPTH)*CountW+:CountW] : {CountW{1'b0}};
      end else begin
        kept = wait_q[entry*CountW+:CountW];
      end
      if (kept != {CountW{1'b0}}) begin
        kept = kept - leave_step;
      end
      if (snp_push && (push_index == entry[CountW-1:0])) begin
        kept = push_wait;
      end
      wait_next[entry*CountW+:CountW] = kept;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= {(DEPTH * CountW) {1'b0}};
    end else begin
      wait_q <= wait_next;
    end
  end

  // Offer a snoop that bypasses the empty queue with the RSP messages queued now
  assign snp_head_wait = (snp_count != {CountW{1'b0}}) ? wait_q[CountW-1:0] : rsp_ahead;

endmodule
