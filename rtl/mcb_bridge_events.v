// Bridge link events and error sources

module mcb_bridge_events #(
    parameter integer NUM_LINKS = 1,
    parameter integer LINK_ERRS = 7
) (
    input wire clk,
    input wire rst_n,

    // Link events
    input wire [NUM_LINKS-1:0] link_down,
    input wire [NUM_LINKS-1:0] link_replay_limit_hit,
    input wire [NUM_LINKS-1:0] link_crc_error,
    input wire [NUM_LINKS-1:0] link_seq_error,
    input wire [NUM_LINKS-1:0] link_proto_error,
    input wire [NUM_LINKS-1:0] link_credit_error,
    input wire [NUM_LINKS-1:0] link_replay_timeout,
    input wire [NUM_LINKS-1:0] link_peer_reset,

    // Filter presence drop
    output wire       drop_valid,
    output reg  [1:0] drop_link,

    // Error sources of the links, seven kinds per link
    output wire [NUM_LINKS*LINK_ERRS-1:0] err_valid,
    output wire [NUM_LINKS*LINK_ERRS*4-1:0] err_kind,
    output wire [NUM_LINKS*LINK_ERRS*48-1:0] err_addr,
    output wire [NUM_LINKS*LINK_ERRS*10-1:0] err_id,
    output wire [NUM_LINKS*LINK_ERRS*2-1:0] err_link
);

  // Shared include files define more names than this unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "mcb_defs.vh"
  `include "mcb_csr_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer KIND_W = MCB_ERR_KIND_W;
  localparam integer ADDR_W = MCB_ADDR_W;
  localparam integer TXNID_W = MCB_TXNID_W;

  // Queue one presence drop per link that goes down
  reg  [NUM_LINKS-1:0] down_q;
  reg  [NUM_LINKS-1:0] drop_pending_q;
  wire [NUM_LINKS-1:0] drop_pick;

  mcb_rr_arb #(
      .N(NUM_LINKS)
  ) u_drop_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (drop_pending_q),
      .advance(drop_valid),
      .grant  (drop_pick)
  );

  always @* begin : pick_index
    integer l;
    drop_link = 2'd0;
    for (l = 0; l < NUM_LINKS; l = l + 1) begin
      if (drop_pick[l]) begin
        drop_link = l[1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      down_q <= {NUM_LINKS{1'b0}};
      drop_pending_q <= {NUM_LINKS{1'b0}};
    end else begin
      down_q <= link_down;
      drop_pending_q <= (drop_pending_q & ~drop_pick) | (link_down & ~down_q);
    end
  end

  assign drop_valid = |drop_pending_q;

  // Turn the replay-limit level into one report
  reg  [NUM_LINKS-1:0] limit_q;
  wire [NUM_LINKS-1:0] limit_rise = link_replay_limit_hit & ~limit_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_q <= {NUM_LINKS{1'b0}};
    end else begin
      limit_q <= link_replay_limit_hit;
    end
  end

  // List the link reports, seven kinds per link
  genvar e;
  generate
    for (e = 0; e < NUM_LINKS; e = e + 1) begin : g_link_err
      localparam integer BASE = LINK_ERRS * e;
      localparam [1:0] LINK = e;

      assign err_valid[BASE+:LINK_ERRS] = {
        limit_rise[e],
        link_peer_reset[e],
        link_replay_timeout[e],
        link_credit_error[e],
        link_proto_error[e],
        link_seq_error[e],
        link_crc_error[e]
      };
      assign err_kind[BASE*KIND_W+:LINK_ERRS*KIND_W] = {
        MCB_ERR_REPLAY_LIMIT,
        MCB_ERR_PEER_RESET,
        MCB_ERR_REPLAY_TIMEOUT,
        MCB_ERR_CREDIT,
        MCB_ERR_PROTOCOL,
        MCB_ERR_SEQUENCE,
        MCB_ERR_CRC
      };
      assign err_addr[BASE*ADDR_W+:LINK_ERRS*ADDR_W] = {(LINK_ERRS * ADDR_W) {1'b0}};
      assign err_id[BASE*TXNID_W+:LINK_ERRS*TXNID_W] = {(LINK_ERRS * TXNID_W) {1'b0}};
      assign err_link[BASE*2+:LINK_ERRS*2] = {LINK_ERRS{LINK}};
    end
  endgenerate

endmodule
