// Outbound tracker

module mcb_out_tracker #(
    parameter integer NUM_LINKS    = 1,
    parameter integer ENTRIES      = 128,
    parameter integer RSNP_ENTRIES = 64,
    parameter integer WAIT_ENTRIES = 32,
    parameter integer WAIT_SLOTS   = 8
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire [          1:0] cfg_socket_id,
    input wire [NUM_LINKS-1:0] link_up,
    input wire [NUM_LINKS-1:0] link_down,

    // Die requests
    input  wire        trk_req_valid,
    output wire        trk_req_ready,
    input  wire [ 2:0] trk_req_opcode,
    // Line offset bits are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [47:0] trk_req_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ 9:0] trk_req_txnid,
    input  wire [ 1:0] trk_req_link,
    input  wire        trk_req_given,

    // Line of the next request at the tracker input
    // Line offset bits are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [47:0] trk_req_next_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire        trk_req_next_wb,

    // Line of a die SnpRespData just taken, whose WriteBack may still be on its way in
    output wire                 trk_give_valid,
    output wire [         47:0] trk_give_addr,
    // Links that take no more requests until they are UP or DOWN
    output wire [NUM_LINKS-1:0] trk_req_link_full,

    // Die CompAck and SnpResp
    input  wire       trk_rsp_in_valid,
    output wire       trk_rsp_in_ready,
    input  wire [1:0] trk_rsp_in_opcode,
    input  wire [9:0] trk_rsp_in_txnid,
    // Fields that CompAck and SnpResp do not carry
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [9:0] trk_rsp_in_dbid,
    input  wire       trk_rsp_in_err,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [1:0] trk_rsp_in_state,

    // Die WriteData and SnpRespData
    input  wire         trk_dat_in_valid,
    output wire         trk_dat_in_ready,
    input  wire [  1:0] trk_dat_in_opcode,
    input  wire [  9:0] trk_dat_in_txnid,
    // Fields that WriteData and SnpRespData do not carry
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  9:0] trk_dat_in_dbid,
    input  wire         trk_dat_in_err,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [  1:0] trk_dat_in_state,
    input  wire         trk_dat_in_dirty,
    input  wire [511:0] trk_dat_in_data,

    // Comp to requesters
    output wire       trk_rsp_out_valid,
    input  wire       trk_rsp_out_ready,
    output wire [1:0] trk_rsp_out_opcode,
    output wire [9:0] trk_rsp_out_txnid,
    output wire [9:0] trk_rsp_out_dbid,
    output wire [1:0] trk_rsp_out_state,
    output wire       trk_rsp_out_err,

    // Comps the die has taken from die_rsp_out
    input wire       trk_die_comp_valid,
    input wire [9:0] trk_die_comp_dbid,

    // CompData to requesters
    output wire         trk_dat_out_valid,
    input  wire         trk_dat_out_ready,
    output wire [  1:0] trk_dat_out_opcode,
    output wire [  9:0] trk_dat_out_txnid,
    output wire [  9:0] trk_dat_out_dbid,
    output wire [  1:0] trk_dat_out_state,
    output wire         trk_dat_out_dirty,
    output wire         trk_dat_out_err,
    output wire [511:0] trk_dat_out_data,

    // Remote snoops to the die
    output wire        trk_snp_out_valid,
    input  wire        trk_snp_out_ready,
    output wire [ 1:0] trk_snp_out_opcode,
    output wire [47:0] trk_snp_out_addr,
    output wire [ 9:0] trk_snp_out_txnid,

    // From the links
    input  wire         lrx_rsp_valid,
    output wire         lrx_rsp_ready,
    input  wire [127:0] lrx_rsp_hdr,
    input  wire [  1:0] lrx_rsp_link,

    input  wire         lrx_dat_valid,
    output wire         lrx_dat_ready,
    input  wire [127:0] lrx_dat_hdr,
    input  wire [511:0] lrx_dat_data,
    input  wire [  1:0] lrx_dat_link,

    input  wire         lrx_snp_valid,
    output wire         lrx_snp_ready,
    input  wire [127:0] lrx_snp_hdr,
    input  wire [  1:0] lrx_snp_link,

    // To the links, REQ on one output per link
    output wire [    NUM_LINKS-1:0] ltx_req_valid,
    input  wire [    NUM_LINKS-1:0] ltx_req_ready,
    output wire [NUM_LINKS*128-1:0] ltx_req_hdr,
    output wire [NUM_LINKS*512-1:0] ltx_req_data,

    output wire         ltx_rsp_valid,
    input  wire         ltx_rsp_ready,
    output wire [127:0] ltx_rsp_hdr,
    output wire [  1:0] ltx_rsp_link,

    output wire         ltx_dat_valid,
    input  wire         ltx_dat_ready,
    output wire [127:0] ltx_dat_hdr,
    output wire [511:0] ltx_dat_data,
    output wire [  1:0] ltx_dat_link,

    output wire [NUM_LINKS-1:0] snp_credit_free,

    // Protocol errors, one report slot for each input that can bring one in a cycle
    output wire [  6:0] err_valid,
    output wire [ 27:0] err_kind,
    output wire [335:0] err_addr,
    output wire [ 69:0] err_id,
    output wire [ 13:0] err_link
);

  // Shared include files define more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "mcb_defs.vh"
  `include "mcb_flit.vh"
  `include "mcb_csr_map.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "mcb_out_tracker_hdr.vh"

  localparam integer LINE_W = MCB_LINE_ADDR_W;
  localparam integer OFFSET_W = MCB_LINE_OFFSET_W;
  localparam integer DATA_W = MCB_LINE_W;
  localparam integer HDR_W = MCB_SLOT_W;
  localparam integer TXNID_W = MCB_TXNID_W;
  localparam integer EW = $clog2(ENTRIES);
  localparam integer RETIRES = 4;
  localparam integer ISSUE_DEPTH = 4;
  localparam integer REQ_W = HDR_W + DATA_W;

  // Entry table
  reg [        ENTRIES-1:0] ent_valid_q;
  reg [        ENTRIES-1:0] ent_wd_q;
  reg [        ENTRIES-1:0] ent_sent_q;
  reg [        ENTRIES-1:0] ent_data_q;
  reg [        ENTRIES-1:0] ent_comp_q;
  reg [        ENTRIES-1:0] ent_fwd_q;
  reg [        ENTRIES-1:0] ent_ack_q;
  reg [        ENTRIES-1:0] ent_answered_q;
  reg [        ENTRIES-1:0] ent_hold_q;
  reg [        ENTRIES-1:0] ent_lost_q;
  reg [        ENTRIES-1:0] ent_issue_q;
  reg [ ENTRIES*LINE_W-1:0] ent_line_q;
  reg [                2:0] ent_op_q       [0:ENTRIES-1];
  reg [ENTRIES*TXNID_W-1:0] ent_txnid_q;
  reg [      ENTRIES*2-1:0] ent_link_q;

  reg [        ENTRIES-1:0] ent_read;
  reg [        ENTRIES-1:0] ent_wb;
  reg [        ENTRIES-1:0] ent_evict;
  reg [        ENTRIES-1:0] ent_down;
  reg [        ENTRIES-1:0] ent_rest_down;
  reg [        ENTRIES-1:0] ent_open;

  always @* begin : kinds
    integer e;
    integer l;
    for (e = 0; e < ENTRIES; e = e + 1) begin
      ent_wb[e] = (ent_op_q[e] == MCB_DREQ_WRITE_BACK);
      ent_evict[e] = (ent_op_q[e] == MCB_DREQ_EVICT);
      ent_read[e] = !ent_wb[e] && !ent_evict[e];
      ent_down[e] = 1'b0;
      ent_rest_down[e] = 1'b1;
      ent_open[e] = 1'b0;
      for (l = 0; l < NUM_LINKS; l = l + 1) begin
        ent_open[e] = ent_open[e] || ((link_up[l] || link_down[l]) && (ent_link_q[e*2+:2] == l[1:0]));
        ent_down[e] = ent_down[e] || (link_down[l] && (ent_link_q[e*2+:2] == l[1:0]));
        ent_rest_down[e] = ent_rest_down[e] && (link_down[l] || (ent_link_q[e*2+:2] == l[1:0]));
      end
    end
  end

  // Reads whose forwarder's link is DOWN, and WriteBacks whose buffer a snoop waits to read
  wire [ENTRIES-1:0] ent_fwd_down;
  wire [ENTRIES-1:0] ent_buffer_wait;

  // Free entry, chosen a cycle ahead, and the request that takes it
  wire [     EW-1:0] free_idx;
  wire               alloc_fire;
  wire               give_valid;
  wire [ LINE_W-1:0] give_line;
  wire [        2:0] alloc_opcode;
  wire [ LINE_W-1:0] req_line;
  wire [TXNID_W-1:0] alloc_txnid;
  wire [        1:0] alloc_link;
  wire               alloc_given;

  mcb_out_tracker_wait #(
      .NUM_LINKS   (NUM_LINKS),
      .ENTRIES     (ENTRIES),
      .SLOTS       (WAIT_SLOTS),
      .WAIT_ENTRIES(WAIT_ENTRIES),
      .LINE_W      (LINE_W),
      .TXNID_W     (TXNID_W),
      .EW          (EW)
  ) u_wait (
      .clk         (clk),
      .rst_n       (rst_n),
      .link_up     (link_up),
      .link_down   (link_down),
      .in_valid    (trk_req_valid),
      .in_ready    (trk_req_ready),
      .in_opcode   (trk_req_opcode),
      .in_line     (trk_req_addr[MCB_ADDR_W-1:OFFSET_W]),
      .in_txnid    (trk_req_txnid),
      .in_link     (trk_req_link),
      .in_given    (trk_req_given),
      .next_line   (trk_req_next_addr[MCB_ADDR_W-1:OFFSET_W]),
      .next_wb     (trk_req_next_wb),
      .give_valid  (give_valid),
      .give_line   (give_line),
      .ent_valid   (ent_valid_q),
      .ent_line    (ent_line_q),
      .ent_hold    (ent_hold_q | ent_buffer_wait),
      .free_idx    (free_idx),
      .link_full   (trk_req_link_full),
      .alloc_fire  (alloc_fire),
      .alloc_opcode(alloc_opcode),
      .alloc_line  (req_line),
      .alloc_txnid (alloc_txnid),
      .alloc_link  (alloc_link),
      .alloc_given (alloc_given)
  );

  wire req_is_wb = (alloc_opcode == MCB_DREQ_WRITE_BACK);

  assign trk_give_valid = give_valid;
  assign trk_give_addr  = {give_line, {OFFSET_W{1'b0}}};

  // Entry fields seen by the issue picks
  reg [ENTRIES*(3+LINE_W)-1:0] issue_view;

  always @* begin : issue_fields
    integer e;
    for (e = 0; e < ENTRIES; e = e + 1) begin
      issue_view[e*(3+LINE_W)+:3+LINE_W] = {ent_op_q[e], ent_line_q[e*LINE_W+:LINE_W]};
    end
  end

  // Match WriteData to its WriteBack
  wire in_wd = (trk_dat_in_opcode == MCB_DDAT_WRITE_DATA);
  wire in_srd = (trk_dat_in_opcode == MCB_DDAT_SNP_RESP_DATA);
  reg [ENTRIES-1:0] wd_match;
  reg wd_hit;
  reg [EW-1:0] wd_idx;

  always @* begin : wd_cam
    integer e;
    wd_hit = 1'b0;
    wd_idx = {EW{1'b0}};
    for (e = 0; e < ENTRIES; e = e + 1) begin
      wd_match[e] = ent_valid_q[e] && ent_wb[e] && !ent_wd_q[e] &&
          (ent_txnid_q[e*TXNID_W+:TXNID_W] == trk_dat_in_txnid);
      wd_hit = wd_hit || wd_match[e];
      wd_idx = wd_idx | (wd_match[e] ? e[EW-1:0] : {EW{1'b0}});
    end
  end

  // WriteData always goes in at once, so the die DAT channel never waits on REQ credits
  wire wd_fire = trk_dat_in_valid && in_wd && wd_hit;

  // A beat with dirty clear says the die has already answered a snoop with this data. Its
  // WriteBack is completed here and never sent, because the home already has the data.
  wire wd_given = wd_fire && !trk_dat_in_dirty;
  wire wd_bad = trk_dat_in_valid && in_wd && !wd_hit;
  wire dat_other_bad = trk_dat_in_valid && !in_wd && !in_srd;
  wire rsnp_dat_ready;
  assign trk_dat_in_ready = in_srd ? rsnp_dat_ready : 1'b1;

  // WriteBacks and the line buffer
  // A WriteBack is built only once its link is UP or DOWN, so the link's send queue holds only
  // WriteBacks that the link can take
  wire [ENTRIES-1:0] ent_wb_ready = ent_valid_q & ent_wb & ent_wd_q & ~ent_sent_q & ~ent_comp_q &
      ent_open;
  wire wd_open = |(wd_match & ent_open) && !wd_given;
  wire lb_rd_req;
  wire [EW-1:0] lb_rd_idx;
  wire lb_rd_grant;
  wire [DATA_W-1:0] lb_rd_data;
  wire sent_valid;
  wire [EW-1:0] sent_idx;
  wire [NUM_LINKS-1:0] wb_send_valid;
  wire [NUM_LINKS-1:0] wb_send_pop;
  wire [NUM_LINKS*REQ_W-1:0] wb_send_data;

  mcb_out_tracker_wb #(
      .NUM_LINKS(NUM_LINKS),
      .ENTRIES(ENTRIES),
      .LINE_W(LINE_W),
      .DATA_W(DATA_W),
      .HDR_W(HDR_W)
  ) u_wb (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_socket_id(cfg_socket_id),
      .ent_ready    (ent_wb_ready),
      .ent_line     (ent_line_q),
      .ent_link     (ent_link_q),
      .wd_fire      (wd_fire),
      .wd_open      (wd_open),
      .wd_idx       (wd_idx),
      .wd_match     (wd_match),
      .wd_data      (trk_dat_in_data),
      .lb_rd_req    (lb_rd_req),
      .lb_rd_idx    (lb_rd_idx),
      .lb_rd_grant  (lb_rd_grant),
      .lb_rd_data   (lb_rd_data),
      .sent_valid   (sent_valid),
      .sent_idx     (sent_idx),
      .send_valid   (wb_send_valid),
      .send_ready   (wb_send_pop),
      .send_data    (wb_send_data)
  );

  // REQ issue queues and outputs
  wire               issue_queued;
  wire [ENTRIES-1:0] issue_sent_match;
  wire [ENTRIES-1:0] issue_load_match;

  mcb_out_tracker_issue #(
      .NUM_LINKS  (NUM_LINKS),
      .ENTRIES    (ENTRIES),
      .LINE_W     (LINE_W),
      .DATA_W     (DATA_W),
      .HDR_W      (HDR_W),
      .ISSUE_DEPTH(ISSUE_DEPTH)
  ) u_issue (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_socket_id(cfg_socket_id),
      .link_down    (link_down),
      .ent_valid    (ent_valid_q),
      .ent_issue    (ent_issue_q),
      .ent_link     (ent_link_q),
      .ent_fields   (issue_view),
      .new_valid    (alloc_fire && !req_is_wb),
      .new_opcode   (alloc_opcode),
      .new_line     (req_line),
      .new_link     (alloc_link),
      .new_idx      (free_idx),
      .new_queued   (issue_queued),
      .sent_match   (issue_sent_match),
      .load_match   (issue_load_match),
      .wb_send_valid(wb_send_valid),
      .wb_send_ready(wb_send_pop),
      .wb_send_data (wb_send_data),
      .ltx_req_valid(ltx_req_valid),
      .ltx_req_ready(ltx_req_ready),
      .ltx_req_hdr  (ltx_req_hdr),
      .ltx_req_data (ltx_req_data)
  );

  // Link-down completion needs
  // A read that has the home's Comp needs only the forwarder's link, which the Comp names. A Comp
  // that marks its forwarder lost ends the read at once, although the forwarder may still send
  // the line, so the entry is kept out of use until that line arrives or the link to it goes DOWN.
  reg [ENTRIES-1:0] down_need;
  reg [ENTRIES-1:0] stray_risk;
  reg [ENTRIES-1:0] lost_risk;

  always @* begin : down_scan
    integer e;
    for (e = 0; e < ENTRIES; e = e + 1) begin
      down_need[e] = ent_valid_q[e] && ent_read[e] && !ent_comp_q[e] && ent_down[e] &&
          (!ent_data_q[e] || ent_fwd_q[e]);
      down_need[e] = down_need[e] || (ent_valid_q[e] && ent_read[e] && ent_comp_q[e] &&
          !ent_data_q[e] && (ent_fwd_down[e] || ent_lost_q[e]));
      down_need[e] = down_need[e] || (ent_valid_q[e] && !ent_read[e] && !ent_comp_q[e] &&
          ent_down[e] && (ent_evict[e] || ent_wd_q[e]));
      stray_risk[e] = ent_read[e] && ent_sent_q[e] && !ent_data_q[e] && !ent_comp_q[e] &&
          !ent_rest_down[e];
      lost_risk[e] = ent_read[e] && ent_comp_q[e] && !ent_data_q[e] && ent_lost_q[e] &&
          !ent_fwd_down[e];
    end
  end

  // Completions from the links and the die
  wire in_ack = (trk_rsp_in_opcode == MCB_DRSP_COMP_ACK);
  wire in_snp_resp = (trk_rsp_in_opcode == MCB_DRSP_SNP_RESP);
  wire rsp_other_bad = trk_rsp_in_valid && !in_ack && !in_snp_resp;
  wire ack_ready;
  wire rsnp_rsp_ready;
  assign trk_rsp_in_ready = in_ack ? ack_ready : in_snp_resp ? rsnp_rsp_ready : 1'b1;

  wire                  acka_valid;
  wire                  acka_pop;
  wire [     HDR_W+1:0] acka_msg;
  wire                  ackb_valid;
  wire                  ackb_pop;
  wire [     HDR_W+1:0] ackb_msg;
  wire                  ldat_fire;
  wire [        EW-1:0] ldat_idx;
  wire                  ldat_fwd;
  wire                  ldat_stray;
  wire                  comp_read;
  wire                  comp_lost;
  wire                  comp_wbev;
  wire [        EW-1:0] lrsp_idx;
  wire                  ack_fire;
  wire [        EW-1:0] ack_idx;
  wire                  down_data;
  wire [        EW-1:0] down_idx;
  wire                  down_comp;
  wire [   ENTRIES-1:0] ent_given;
  wire [   RETIRES-1:0] retire_valid;
  wire [RETIRES*EW-1:0] retire_idx;
  wire                  ldat_bad;
  wire                  lrsp_bad;
  wire                  ack_bad;

  mcb_out_tracker_comp #(
      .NUM_LINKS(NUM_LINKS),
      .ENTRIES  (ENTRIES),
      .RETIRES  (RETIRES)
  ) u_comp (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_socket_id     (cfg_socket_id),
      .link_down         (link_down),
      .ent_valid         (ent_valid_q),
      .ent_read          (ent_read),
      .ent_wb            (ent_wb),
      .ent_sent          (ent_sent_q),
      .ent_data          (ent_data_q),
      .ent_comp          (ent_comp_q),
      .ent_fwd           (ent_fwd_q),
      .ent_ack           (ent_ack_q),
      .ent_hold          (ent_hold_q),
      .down_need         (down_need),
      .ent_down          (ent_down),
      .local_comp_valid  (wd_given),
      .local_comp_idx    (wd_idx),
      .ent_txnid         (ent_txnid_q),
      .ent_link          (ent_link_q),
      .lrx_rsp_valid     (lrx_rsp_valid),
      .lrx_rsp_ready     (lrx_rsp_ready),
      .lrx_rsp_hdr       (lrx_rsp_hdr),
      .lrx_rsp_link      (lrx_rsp_link),
      .lrx_dat_valid     (lrx_dat_valid),
      .lrx_dat_ready     (lrx_dat_ready),
      .lrx_dat_hdr       (lrx_dat_hdr),
      .lrx_dat_data      (lrx_dat_data),
      .lrx_dat_link      (lrx_dat_link),
      .ack_valid         (trk_rsp_in_valid && in_ack),
      .ack_ready         (ack_ready),
      .ack_txnid         (trk_rsp_in_txnid),
      .die_comp_valid    (trk_die_comp_valid),
      .die_comp_dbid     (trk_die_comp_dbid),
      .trk_rsp_out_valid (trk_rsp_out_valid),
      .trk_rsp_out_ready (trk_rsp_out_ready),
      .trk_rsp_out_opcode(trk_rsp_out_opcode),
      .trk_rsp_out_txnid (trk_rsp_out_txnid),
      .trk_rsp_out_dbid  (trk_rsp_out_dbid),
      .trk_rsp_out_state (trk_rsp_out_state),
      .trk_rsp_out_err   (trk_rsp_out_err),
      .trk_dat_out_valid (trk_dat_out_valid),
      .trk_dat_out_ready (trk_dat_out_ready),
      .trk_dat_out_opcode(trk_dat_out_opcode),
      .trk_dat_out_txnid (trk_dat_out_txnid),
      .trk_dat_out_dbid  (trk_dat_out_dbid),
      .trk_dat_out_state (trk_dat_out_state),
      .trk_dat_out_dirty (trk_dat_out_dirty),
      .trk_dat_out_err   (trk_dat_out_err),
      .trk_dat_out_data  (trk_dat_out_data),
      .acka_valid        (acka_valid),
      .acka_ready        (acka_pop),
      .acka_msg          (acka_msg),
      .ackb_valid        (ackb_valid),
      .ackb_ready        (ackb_pop),
      .ackb_msg          (ackb_msg),
      .ldat_fire         (ldat_fire),
      .ldat_idx          (ldat_idx),
      .ldat_fwd          (ldat_fwd),
      .ldat_stray        (ldat_stray),
      .comp_read         (comp_read),
      .comp_lost         (comp_lost),
      .comp_wbev         (comp_wbev),
      .lrsp_idx          (lrsp_idx),
      .ack_fire          (ack_fire),
      .ack_idx           (ack_idx),
      .down_data         (down_data),
      .down_idx          (down_idx),
      .down_comp         (down_comp),
      .retire_valid      (retire_valid),
      .retire_idx        (retire_idx),
      .ent_fwd_down      (ent_fwd_down),
      .ldat_bad          (ldat_bad),
      .lrsp_bad          (lrsp_bad),
      .ack_bad           (ack_bad)
  );

  // Entry flags
  always @(posedge clk or negedge rst_n) begin : flags
    integer e;
    if (!rst_n) begin
      ent_valid_q <= {ENTRIES{1'b0}};
      ent_wd_q    <= {ENTRIES{1'b0}};
      ent_sent_q  <= {ENTRIES{1'b0}};
      ent_data_q  <= {ENTRIES{1'b0}};
      ent_comp_q  <= {ENTRIES{1'b0}};
      ent_fwd_q   <= {ENTRIES{1'b0}};
      ent_ack_q   <= {ENTRIES{1'b0}};
      ent_answered_q <= {ENTRIES{1'b0}};
      ent_hold_q  <= {ENTRIES{1'b0}};
      ent_lost_q  <= {ENTRIES{1'b0}};
      ent_issue_q <= {ENTRIES{1'b0}};
    end else begin
      for (e = 0; e < ENTRIES; e = e + 1) begin
        if (alloc_fire && (free_idx == e[EW-1:0])) begin
          ent_valid_q[e] <= 1'b1;
          ent_wd_q[e]    <= 1'b0;
          ent_sent_q[e]  <= 1'b0;
          ent_data_q[e]  <= 1'b0;
          ent_comp_q[e]  <= 1'b0;
          ent_fwd_q[e]   <= 1'b0;
          ent_ack_q[e]   <= 1'b0;
          ent_lost_q[e]  <= 1'b0;
          ent_answered_q[e] <= alloc_given;
          ent_issue_q[e] <= !req_is_wb && !issue_queued;
        end else begin
          if (wd_fire && (wd_idx == e[EW-1:0])) begin
            ent_wd_q[e] <= 1'b1;
          end
          if (wd_given && (wd_idx == e[EW-1:0])) begin
            ent_comp_q[e] <= 1'b1;
          end
          if ((sent_valid && (sent_idx == e[EW-1:0])) || issue_sent_match[e]) begin
            ent_sent_q[e] <= 1'b1;
          end
          if (issue_load_match[e]) begin
            ent_issue_q[e] <= 1'b0;
          end
          if (ldat_fire && (ldat_idx == e[EW-1:0])) begin
            ent_data_q[e] <= 1'b1;
            ent_fwd_q[e]  <= ldat_fwd;
          end
          if ((comp_read || comp_wbev) && (lrsp_idx == e[EW-1:0])) begin
            ent_comp_q[e] <= 1'b1;
          end
          if (comp_lost && (lrsp_idx == e[EW-1:0])) begin
            ent_lost_q[e] <= 1'b1;
          end
          if (down_comp && (down_idx == e[EW-1:0])) begin
            ent_comp_q[e] <= 1'b1;
          end
          if (ack_fire && (ack_idx == e[EW-1:0])) begin
            ent_ack_q[e] <= 1'b1;
          end
          if ((lb_rd_grant && (lb_rd_idx == e[EW-1:0])) || (comp_wbev && (lrsp_idx == e[EW-1:0])) ||
              (wd_given && (wd_idx == e[EW-1:0])) || ent_given[e]) begin
            ent_answered_q[e] <= 1'b1;
          end
          if (down_data && (down_idx == e[EW-1:0])) begin
            ent_data_q[e] <= 1'b1;
            ent_fwd_q[e]  <= 1'b0;
          end
          // Keep a read completed before its line out of the free pool while a holder can
          // still forward the line to it
          if (down_data && (down_idx == e[EW-1:0]) && (stray_risk[e] || lost_risk[e])) begin
            ent_hold_q[e] <= 1'b1;
          end else if ((ldat_stray && (ldat_idx == e[EW-1:0])) || ent_rest_down[e] ||
                       (ent_lost_q[e] && ent_fwd_down[e])) begin
            ent_hold_q[e] <= 1'b0;
          end
          if ((retire_valid[0] && (ack_idx == e[EW-1:0])) ||
              (retire_valid[1] && (retire_idx[EW+:EW] == e[EW-1:0])) ||
              (retire_valid[2] && (down_idx == e[EW-1:0])) ||
              (retire_valid[3] && (retire_idx[3*EW+:EW] == e[EW-1:0]))) begin
            ent_valid_q[e] <= 1'b0;
          end
        end
      end
    end
  end

  // Entry fields. Each entry is written under its own enable, because a shifted write of the
  // whole flattened vector costs a shifter per field.
  always @(posedge clk) begin : fields
    integer e;
    for (e = 0; e < ENTRIES; e = e + 1) begin
      if (alloc_fire && (free_idx == e[EW-1:0])) begin
        ent_line_q[e*LINE_W+:LINE_W] <= req_line;
        ent_op_q[e] <= alloc_opcode;
        ent_txnid_q[e*TXNID_W+:TXNID_W] <= alloc_txnid;
        ent_link_q[e*2+:2] <= alloc_link;
      end
    end
  end

  // Answer a forwarding snoop without forwarding while the link to the requester is DISABLED or
  // in INIT, so that the home never waits for a third link
  wire [1:0] snp_fwd_link = socket_link(lrx_snp_hdr[MCB_HDR_FWD_SOCKET_LSB+:2], cfg_socket_id);
  reg snp_fwd_open;
  reg [HDR_W-1:0] snp_hdr;

  always @* begin : fwd_link_state
    integer l;
    snp_fwd_open = 1'b0;
    for (l = 0; l < NUM_LINKS; l = l + 1) begin
      snp_fwd_open = snp_fwd_open || ((link_up[l] || link_down[l]) && (snp_fwd_link == l[1:0]));
    end
    snp_hdr = lrx_snp_hdr;
    snp_hdr[MCB_HDR_FWD_BIT] = lrx_snp_hdr[MCB_HDR_FWD_BIT] && snp_fwd_open;
  end

  // Remote-snoop table
  wire [ENTRIES-1:0] ent_partial = ent_read & (ent_data_q | ent_comp_q);
  wire               rsnp_rsp_valid;
  wire               rsnp_rsp_pop;
  wire [  HDR_W-1:0] rsnp_rsp_hdr;
  wire [        1:0] rsnp_rsp_link;
  wire [        2:0] rsnp_err_valid;
  wire [       47:0] rsnp_err_addr;
  wire [       29:0] rsnp_err_id;
  wire [        1:0] rsnp_err_link;

  mcb_out_tracker_rsnp #(
      .NUM_LINKS   (NUM_LINKS),
      .ENTRIES     (ENTRIES),
      .RSNP_ENTRIES(RSNP_ENTRIES),
      .RETIRES     (RETIRES)
  ) u_rsnp (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_socket_id     (cfg_socket_id),
      .lrx_snp_valid     (lrx_snp_valid),
      .lrx_snp_ready     (lrx_snp_ready),
      .lrx_snp_hdr       (snp_hdr),
      .lrx_snp_link      (lrx_snp_link),
      .ent_valid         (ent_valid_q),
      .ent_line          (ent_line_q),
      .ent_wb            (ent_wb),
      .ent_evict         (ent_evict),
      .ent_wd            (ent_wd_q),
      .ent_partial       (ent_partial),
      .ent_answered      (ent_answered_q),
      .new_valid         (alloc_fire && alloc_given),
      .new_idx           (free_idx),
      .new_line          (req_line),
      .ent_given         (ent_given),
      .give_valid        (give_valid),
      .give_line         (give_line),
      .ent_buffer_wait   (ent_buffer_wait),
      .home_comp_valid   (comp_wbev),
      .home_comp_idx     (lrsp_idx),
      .wd_event_valid    (wd_fire),
      .wd_event_given    (wd_given),
      .wd_event_idx      (wd_idx),
      .retire_valid      (retire_valid),
      .retire_idx        (retire_idx),
      .trk_snp_out_valid (trk_snp_out_valid),
      .trk_snp_out_ready (trk_snp_out_ready),
      .trk_snp_out_opcode(trk_snp_out_opcode),
      .trk_snp_out_addr  (trk_snp_out_addr),
      .trk_snp_out_txnid (trk_snp_out_txnid),
      .ans_rsp_valid     (trk_rsp_in_valid && in_snp_resp),
      .ans_rsp_ready     (rsnp_rsp_ready),
      .ans_rsp_txnid     (trk_rsp_in_txnid),
      .ans_rsp_state     (trk_rsp_in_state),
      .ans_dat_valid     (trk_dat_in_valid && in_srd),
      .ans_dat_ready     (rsnp_dat_ready),
      .ans_dat_txnid     (trk_dat_in_txnid),
      .ans_dat_state     (trk_dat_in_state),
      .ans_dat_dirty     (trk_dat_in_dirty),
      .ans_dat_data      (trk_dat_in_data),
      .lb_rd_req         (lb_rd_req),
      .lb_rd_idx         (lb_rd_idx),
      .lb_rd_grant       (lb_rd_grant),
      .lb_rd_data        (lb_rd_data),
      .rsp_valid         (rsnp_rsp_valid),
      .rsp_ready         (rsnp_rsp_pop),
      .rsp_hdr           (rsnp_rsp_hdr),
      .rsp_link          (rsnp_rsp_link),
      .dat_valid         (ltx_dat_valid),
      .dat_ready         (ltx_dat_ready),
      .dat_hdr           (ltx_dat_hdr),
      .dat_data          (ltx_dat_data),
      .dat_link          (ltx_dat_link),
      .snp_credit_free   (snp_credit_free),
      .err_valid         (rsnp_err_valid),
      .err_addr          (rsnp_err_addr),
      .err_id            (rsnp_err_id),
      .err_link          (rsnp_err_link)
  );

  // Merge responses onto the link
  /* verilator lint_off PINCONNECTEMPTY */
  // Each response carries its own link, so the source index is not needed
  mcb_rr_merge #(
      .N    (3),
      .WIDTH(HDR_W + 2),
      .SEL_W(2)
  ) u_rsp_merge (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid({rsnp_rsp_valid, ackb_valid, acka_valid}),
      .in_ready({rsnp_rsp_pop, ackb_pop, acka_pop}),
      .in_data({rsnp_rsp_link, rsnp_rsp_hdr, ackb_msg, acka_msg}),
      .out_valid(ltx_rsp_valid),
      .out_ready(ltx_rsp_ready),
      .out_data({ltx_rsp_link, ltx_rsp_hdr}),
      .out_source()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Report unexpected messages
  reg [ 3:0] own_err_valid_q;
  reg [39:0] own_err_id_q;
  reg [ 3:0] own_err_link_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_err_valid_q <= 4'd0;
      own_err_id_q    <= 40'd0;
      own_err_link_q  <= 4'd0;
    end else begin
      own_err_valid_q <= {wd_bad || dat_other_bad, ack_bad || rsp_other_bad, lrsp_bad, ldat_bad};
      if (ldat_bad) begin
        own_err_id_q[9:0]   <= lrx_dat_hdr[MCB_HDR_TXNID_LSB+:10];
        own_err_link_q[1:0] <= lrx_dat_link;
      end
      if (lrsp_bad) begin
        own_err_id_q[19:10] <= lrx_rsp_hdr[MCB_HDR_TXNID_LSB+:10];
        own_err_link_q[3:2] <= lrx_rsp_link;
      end
      if (ack_bad || rsp_other_bad) begin
        own_err_id_q[29:20] <= trk_rsp_in_txnid;
      end
      if (wd_bad || dat_other_bad) begin
        own_err_id_q[39:30] <= trk_dat_in_txnid;
      end
    end
  end

  // Own slots first, then the remote-snoop slots
  assign err_valid = {rsnp_err_valid, own_err_valid_q};
  assign err_kind  = {7{MCB_ERR_PROTOCOL}};
  assign err_addr  = {96'd0, rsnp_err_addr, 192'd0};
  assign err_id    = {rsnp_err_id, own_err_id_q};
  assign err_link  = {4'd0, rsnp_err_link, 4'd0, own_err_link_q};

endmodule
