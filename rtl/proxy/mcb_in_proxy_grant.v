// Inbound proxy grant table

module mcb_in_proxy_grant #(
    parameter integer GRANT_ENTRIES = 128,
    parameter integer WRITES = 3
) (
    input  wire                                    clk,
    input  wire                                    rst_n,
    input  wire                                    reserve,
    input  wire [                            41:0] reserve_line,
    input  wire [                             1:0] reserve_link,
    output wire                                    available,
    output wire [       $clog2(GRANT_ENTRIES)-1:0] reserve_index,
    input  wire [                      WRITES-1:0] write_valid,
    input  wire [WRITES*$clog2(GRANT_ENTRIES)-1:0] write_index,
    input  wire                                    ack_valid,
    input  wire [                             9:0] ack_txnid,
    output wire                                    ack_unknown,
    output wire                                    ack_retire,
    input  wire [                            41:0] check_line,
    input  wire [                             1:0] check_link,
    output reg                                     check_hold,
    output reg  [               GRANT_ENTRIES-1:0] grant_valid,
    output reg  [            GRANT_ENTRIES*42-1:0] grant_line,
    output reg  [             GRANT_ENTRIES*2-1:0] grant_link,
    output reg                                     free_valid,
    output reg  [                            47:0] free_addr,
    output reg  [                             1:0] free_link
);

  localparam integer IndexW = $clog2(GRANT_ENTRIES);
  localparam integer CountW = IndexW + 1;

  wire    [       IndexW-1:0] ack_index;
  wire                        ack_in_range;
  wire                        retire;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read by the checker only
  wire    [       CountW-1:0] free_count;
  /* verilator lint_on UNUSEDSIGNAL */

  reg     [GRANT_ENTRIES-1:0] grant_set;
  reg     [GRANT_ENTRIES-1:0] grant_clear;

  integer                     i;
  integer                     w;
  genvar g;

  // Retire the grant named by the CompAck
  assign ack_index = ack_txnid[IndexW-1:0];
  assign ack_in_range = (ack_txnid[9:IndexW] == {(10 - IndexW) {1'b0}});
  assign retire = ack_valid && ack_in_range && grant_valid[ack_index];
  assign ack_unknown = ack_valid && !retire;
  assign ack_retire = retire;

  // Grant valid bits
  always @(*) begin
    grant_set   = {GRANT_ENTRIES{1'b0}};
    grant_clear = {GRANT_ENTRIES{1'b0}};
    if (retire) begin
      grant_clear[ack_index] = 1'b1;
    end
    for (w = 0; w < WRITES; w = w + 1) begin
      if (write_valid[w]) begin
        grant_set[write_index[IndexW*w+:IndexW]] = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_valid <= {GRANT_ENTRIES{1'b0}};
    end else begin
      grant_valid <= (grant_valid & ~grant_clear) | grant_set;
    end
  end

  // Record the line at reservation. The index stays reserved until its CompAck, and the grant
  // only becomes visible when its valid bit is set, so the early write is safe.
  generate
    for (g = 0; g < GRANT_ENTRIES; g = g + 1) begin : g_entry
      always @(posedge clk) begin
        if (reserve && (reserve_index == g)) begin
          grant_line[42*g+:42] <= reserve_line;
          grant_link[2*g+:2]   <= reserve_link;
        end
      end
    end
  endgenerate

  // Hold a request whose socket still owes the CompAck for its line
  always @(*) begin
    check_hold = 1'b0;
    for (i = 0; i < GRANT_ENTRIES; i = i + 1) begin
      if (grant_valid[i] && (grant_line[42*i+:42] == check_line) &&
          (grant_link[2*i+:2] == check_link)) begin
        check_hold = 1'b1;
      end
    end
  end

  // Announce each retired grant
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid <= 1'b0;
      free_addr  <= 48'd0;
      free_link  <= 2'd0;
    end else begin
      free_valid <= retire;
      if (retire) begin
        free_addr <= {grant_line[42*ack_index+:42], 6'd0};
        free_link <= grant_link[2*ack_index+:2];
      end
    end
  end

  // Free grant indices
  mcb_in_proxy_free #(
      .N(GRANT_ENTRIES)
  ) u_free (
      .clk       (clk),
      .rst_n     (rst_n),
      .pop       (reserve),
      .available (available),
      .pop_index (reserve_index),
      .push      (retire),
      .push_index(ack_index),
      .count     (free_count)
  );

endmodule
