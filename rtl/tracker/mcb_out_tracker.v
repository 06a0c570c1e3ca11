// Outbound tracker

module mcb_out_tracker #(
    parameter integer NUM_LINKS    = 1,
    parameter integer ENTRIES      = 128,
    parameter integer RSNP_ENTRIES = 64
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire [          1:0] cfg_socket_id,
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

    // To the links
    output wire         ltx_req_valid,
    input  wire         ltx_req_ready,
    output wire [127:0] ltx_req_hdr,
    output wire [511:0] ltx_req_data,
    output wire [  1:0] ltx_req_link,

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

    // Protocol errors
    output reg        err_valid,
    output reg [ 3:0] err_kind,
    output reg [47:0] err_addr,
    output reg [ 9:0] err_id,
    output reg [ 1:0] err_link
);

  // Shared include files define more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "mcb_defs.vh"
  `include "mcb_flit.vh"
  `include "mcb_csr_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LINE_W = MCB_LINE_ADDR_W;
  localparam integer OFFSET_W = MCB_LINE_OFFSET_W;
  localparam integer DATA_W = MCB_LINE_W;
  localparam integer HDR_W = MCB_SLOT_W;
  localparam integer TXNID_W = MCB_TXNID_W;
  localparam integer EW = $clog2(ENTRIES);
  localparam [10:0] ENTRIES_ID = ENTRIES[10:0];
  localparam integer RETIRES = 3;
  localparam integer ISSUE_W = 3 + LINE_W + EW + 2;
  localparam integer ACK_W = TXNID_W + 2;
  localparam integer REQ_W = HDR_W + DATA_W + 2;
  localparam integer CMP_W = 2 + 2 * TXNID_W + 2 + 1;
  localparam integer CDAT_W = 2 + 2 * TXNID_W + 2 + 2 + DATA_W;

  // Header fields
  function automatic [HDR_W-1:0] make_hdr;
    input [4:0] opcode;
    input [1:0] src;
    input [9:0] txnid;
    input [LINE_W-1:0] line;
    begin
      make_hdr = {HDR_W{1'b0}};
      make_hdr[MCB_HDR_OP_LSB+:5] = opcode;
      make_hdr[MCB_HDR_SRC_LSB+:2] = src;
      make_hdr[MCB_HDR_TXNID_LSB+:10] = txnid;
      make_hdr[MCB_HDR_ADDR_LSB+OFFSET_W+:LINE_W] = line;
    end
  endfunction

  // Link opcode of a die request
  function automatic [4:0] req_lop;
    input [2:0] opcode;
    begin
      case (opcode)
        MCB_DREQ_READ_SHARED: req_lop = MCB_LOP_READ_SHARED;
        MCB_DREQ_READ_UNIQUE: req_lop = MCB_LOP_READ_UNIQUE;
        MCB_DREQ_CLEAN_UNIQUE: req_lop = MCB_LOP_CLEAN_UNIQUE;
        MCB_DREQ_WRITE_BACK: req_lop = MCB_LOP_WRITE_BACK;
        default: req_lop = MCB_LOP_EVICT;
      endcase
    end
  endfunction

  // Entry table
  reg [       ENTRIES-1:0] ent_valid_q;
  reg [       ENTRIES-1:0] ent_wd_q;
  reg [       ENTRIES-1:0] ent_sent_q;
  reg [       ENTRIES-1:0] ent_data_q;
  reg [       ENTRIES-1:0] ent_comp_q;
  reg [       ENTRIES-1:0] ent_fwd_q;
  reg [       ENTRIES-1:0] ent_ack_q;
  reg [       ENTRIES-1:0] ent_answered_q;
  reg [ENTRIES*LINE_W-1:0] ent_line_q;
  reg [               2:0] ent_op_q       [0:ENTRIES-1];
  reg [       TXNID_W-1:0] ent_txnid_q    [0:ENTRIES-1];
  reg [               1:0] ent_link_q     [0:ENTRIES-1];
  reg [       TXNID_W-1:0] ent_dbid_q     [0:ENTRIES-1];

  reg [       ENTRIES-1:0] ent_read;
  reg [       ENTRIES-1:0] ent_wb;
  reg [       ENTRIES-1:0] ent_evict;
  reg [       ENTRIES-1:0] ent_down;

  always @* begin : kinds
    integer e;
    integer l;
    for (e = 0; e < ENTRIES; e = e + 1) begin
      ent_wb[e] = (ent_op_q[e] == MCB_DREQ_WRITE_BACK);
      ent_evict[e] = (ent_op_q[e] == MCB_DREQ_EVICT);
      ent_read[e] = !ent_wb[e] && !ent_evict[e];
      ent_down[e] = 1'b0;
      for (l = 0; l < NUM_LINKS; l = l + 1) begin
        ent_down[e] = ent_down[e] || (link_down[l] && (ent_link_q[e] == l[1:0]));
      end
    end
  end

  // Same-line CAM for die requests
  wire [LINE_W-1:0] req_line = trk_req_addr[MCB_ADDR_W-1:OFFSET_W];
  reg               req_hit;

  always @* begin : req_cam
    integer e;
    req_hit = 1'b0;
    for (e = 0; e < ENTRIES; e = e + 1) begin
      req_hit = req_hit || (ent_valid_q[e] && (ent_line_q[e*LINE_W+:LINE_W] == req_line));
    end
  end

  // Free entry, chosen a cycle ahead
  wire          free_valid;
  wire [EW-1:0] free_idx;
  wire          issue_in_ready;
  wire          alloc_fire;

  mcb_out_tracker_pick #(
      .N    (ENTRIES),
      .IDX_W(EW)
  ) u_free_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (~ent_valid_q),
      .take      (alloc_fire),
      .pick_valid(free_valid),
      .pick_idx  (free_idx)
  );

  assign trk_req_ready = free_valid && !req_hit && issue_in_ready;
  assign alloc_fire = trk_req_valid && trk_req_ready;
  wire               req_is_wb = (trk_req_opcode == MCB_DREQ_WRITE_BACK);

  // Issue queue for requests that carry no data
  wire               issue_valid;
  wire               issue_pop;
  wire [ISSUE_W-1:0] issue_data;
  wire [        2:0] issue_op;
  wire [ LINE_W-1:0] issue_line;
  wire [     EW-1:0] issue_idx;
  wire [        1:0] issue_link;
  /* verilator lint_off UNUSEDSIGNAL */
  // Queue levels are watched by the bound checker only
  wire [        2:0] issue_count;
  wire [       EW:0] wbq_count;
  wire [        2:0] acka_count;
  wire [        2:0] ackb_count;
  /* verilator lint_on UNUSEDSIGNAL */

  mcb_fifo #(
      .WIDTH(ISSUE_W),
      .DEPTH(4)
  ) u_issue_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (alloc_fire && !req_is_wb),
      .in_ready (issue_in_ready),
      .in_data  ({trk_req_opcode, req_line, free_idx, trk_req_link}),
      .out_valid(issue_valid),
      .out_ready(issue_pop),
      .out_data (issue_data),
      .count    (issue_count)
  );

  assign {issue_op, issue_line, issue_idx, issue_link} = issue_data;
  wire [HDR_W-1:0] issue_hdr = make_hdr(
      req_lop(issue_op), cfg_socket_id, {{(TXNID_W - EW) {1'b0}}, issue_idx}, issue_line
  );

  // Match WriteData to its WriteBack
  wire in_wd = (trk_dat_in_opcode == MCB_DDAT_WRITE_DATA);
  wire in_srd = (trk_dat_in_opcode == MCB_DDAT_SNP_RESP_DATA);
  reg wd_hit;
  reg [EW-1:0] wd_idx;

  always @* begin : wd_cam
    integer e;
    wd_hit = 1'b0;
    wd_idx = {EW{1'b0}};
    for (e = 0; e < ENTRIES; e = e + 1) begin
      if (ent_valid_q[e] && ent_wb[e] && !ent_wd_q[e] && (ent_txnid_q[e] == trk_dat_in_txnid)) begin
        wd_hit = 1'b1;
        wd_idx = wd_idx | e[EW-1:0];
      end
    end
  end

  // WriteData always goes in at once, so the die DAT channel never waits on REQ credits
  wire wd_fire = trk_dat_in_valid && in_wd && wd_hit;
  wire wd_bad = trk_dat_in_valid && in_wd && !wd_hit;
  wire dat_other_bad = trk_dat_in_valid && !in_wd && !in_srd;
  wire rsnp_dat_ready;
  assign trk_dat_in_ready = in_srd ? rsnp_dat_ready : 1'b1;

  // WriteBacks ready to send
  wire          wbq_valid;
  wire [EW-1:0] wbq_idx;
  wire          wb_rd_grant;
  /* verilator lint_off UNUSEDSIGNAL */
  // Room is certain because each entry queues once
  wire          wbq_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  mcb_fifo #(
      .WIDTH(EW),
      .DEPTH(ENTRIES)
  ) u_wb_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wd_fire),
      .in_ready (wbq_in_ready),
      .in_data  (wd_idx),
      .out_valid(wbq_valid),
      .out_ready(wb_rd_grant),
      .out_data (wbq_idx),
      .count    (wbq_count)
  );

  // Line buffers
  wire              lb_rd_req;
  wire [    EW-1:0] lb_rd_idx;
  wire              lb_rd_grant;
  reg               rd_turn_q;
  reg               wb_pend_q;
  reg               wb_pend_send_q;
  reg  [ HDR_W-1:0] wb_pend_hdr_q;
  reg  [       1:0] wb_pend_link_q;
  reg               wb_out_valid_q;
  reg  [ HDR_W-1:0] wb_out_hdr_q;
  reg  [DATA_W-1:0] wb_out_data_q;
  reg  [       1:0] wb_out_link_q;
  wire              wb_out_pop;
  wire [DATA_W-1:0] ram_rdata;

  wire              wb_rd_req = wbq_valid && !wb_pend_q && !wb_out_valid_q;
  assign wb_rd_grant = !wd_fire && wb_rd_req && (!lb_rd_req || !rd_turn_q);
  assign lb_rd_grant = !wd_fire && lb_rd_req && !wb_rd_grant;

  // A queued WriteBack whose entry already finished (link down) is dropped at its read
  wire wb_rd_send = ent_valid_q[wbq_idx] && ent_wb[wbq_idx] && ent_wd_q[wbq_idx] &&
      !ent_sent_q[wbq_idx];

  mcb_ram_sp #(
      .DEPTH(ENTRIES),
      .WIDTH(DATA_W)
  ) u_line_ram (
      .clk  (clk),
      .ce   (wd_fire || wb_rd_grant || lb_rd_grant),
      .we   (wd_fire),
      .addr (wd_fire ? wd_idx : wb_rd_grant ? wbq_idx : lb_rd_idx),
      .wdata(trk_dat_in_data),
      .rdata(ram_rdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_turn_q <= 1'b0;
      wb_pend_q <= 1'b0;
      wb_pend_send_q <= 1'b0;
      wb_out_valid_q <= 1'b0;
    end else begin
      if (wb_rd_grant) begin
        rd_turn_q <= 1'b1;
      end else if (lb_rd_grant) begin
        rd_turn_q <= 1'b0;
      end
      wb_pend_q <= wb_rd_grant;
      wb_pend_send_q <= wb_rd_grant && wb_rd_send;
      if (wb_pend_send_q) begin
        wb_out_valid_q <= 1'b1;
      end else if (wb_out_pop) begin
        wb_out_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (wb_rd_grant) begin
      wb_pend_hdr_q <= make_hdr(
          MCB_LOP_WRITE_BACK,
          cfg_socket_id,
          {
            {(TXNID_W - EW) {1'b0}}, wbq_idx
          },
          ent_line_q[wbq_idx*LINE_W+:LINE_W]
      );
      wb_pend_link_q <= ent_link_q[wbq_idx];
    end
    if (wb_pend_q) begin
      wb_out_hdr_q  <= wb_pend_hdr_q;
      wb_out_link_q <= wb_pend_link_q;
      wb_out_data_q <= ram_rdata;
    end
  end

  // Merge requests onto the link
  mcb_out_tracker_merge #(
      .N(2),
      .W(REQ_W)
  ) u_req_merge (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid({wb_out_valid_q, issue_valid}),
      .in_ready({wb_out_pop, issue_pop}),
      .in_data({wb_out_link_q, wb_out_data_q, wb_out_hdr_q, issue_link, {DATA_W{1'b0}}, issue_hdr}),
      .out_valid(ltx_req_valid),
      .out_ready(ltx_req_ready),
      .out_data({ltx_req_link, ltx_req_data, ltx_req_hdr})
  );

  // Die output registers
  wire              cdat_in_valid;
  wire              cdat_in_ready;
  wire [CDAT_W-1:0] cdat_in_data;
  wire              cmp_in_valid;
  wire              cmp_in_ready;
  wire [ CMP_W-1:0] cmp_in_data;

  mcb_skid #(
      .WIDTH(CDAT_W)
  ) u_dat_out_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(cdat_in_valid),
      .in_ready(cdat_in_ready),
      .in_data(cdat_in_data),
      .out_valid(trk_dat_out_valid),
      .out_ready(trk_dat_out_ready),
      .out_data({
        trk_dat_out_opcode,
        trk_dat_out_txnid,
        trk_dat_out_dbid,
        trk_dat_out_state,
        trk_dat_out_dirty,
        trk_dat_out_err,
        trk_dat_out_data
      })
  );

  mcb_skid #(
      .WIDTH(CMP_W)
  ) u_rsp_out_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(cmp_in_valid),
      .in_ready(cmp_in_ready),
      .in_data(cmp_in_data),
      .out_valid(trk_rsp_out_valid),
      .out_ready(trk_rsp_out_ready),
      .out_data({
        trk_rsp_out_opcode, trk_rsp_out_txnid, trk_rsp_out_dbid, trk_rsp_out_state, trk_rsp_out_err
      })
  );

  // Link CompData
  wire [   4:0] ldat_op = lrx_dat_hdr[MCB_HDR_OP_LSB+:5];
  wire [   9:0] ldat_txnid = lrx_dat_hdr[MCB_HDR_TXNID_LSB+:10];
  wire [EW-1:0] ldat_idx = ldat_txnid[EW-1:0];
  wire          ldat_fwd = lrx_dat_hdr[MCB_HDR_FWD_BIT];
  reg           ldat_drop;

  always @* begin : ldat_down
    integer l;
    ldat_drop = 1'b0;
    for (l = 0; l < NUM_LINKS; l = l + 1) begin
      ldat_drop = ldat_drop || (link_down[l] && (lrx_dat_link == l[1:0]));
    end
  end

  wire ldat_ok = (ldat_op == MCB_LOP_COMP_DATA) && ({1'b0, ldat_txnid} < ENTRIES_ID) &&
      ent_valid_q[ldat_idx] && ent_read[ldat_idx] && !ent_data_q[ldat_idx];
  wire ldat_fire = lrx_dat_valid && !ldat_drop && ldat_ok && cdat_in_ready;
  wire ldat_bad = lrx_dat_valid && !ldat_drop && !ldat_ok;
  assign lrx_dat_ready = ldat_drop || !ldat_ok || cdat_in_ready;

  // Link Comp
  wire [   4:0] lrsp_op = lrx_rsp_hdr[MCB_HDR_OP_LSB+:5];
  wire [   9:0] lrsp_txnid = lrx_rsp_hdr[MCB_HDR_TXNID_LSB+:10];
  wire [   9:0] lrsp_dbid = lrx_rsp_hdr[MCB_HDR_DBID_LSB+:10];
  wire [EW-1:0] lrsp_idx = lrsp_txnid[EW-1:0];
  wire          ackb_in_ready;
  reg           lrsp_drop;

  always @* begin : lrsp_down
    integer l;
    lrsp_drop = 1'b0;
    for (l = 0; l < NUM_LINKS; l = l + 1) begin
      lrsp_drop = lrsp_drop || (link_down[l] && (lrx_rsp_link == l[1:0]));
    end
  end

  wire lrsp_read_ok = ent_read[lrsp_idx] && !ent_comp_q[lrsp_idx] &&
      !(ent_data_q[lrsp_idx] && !ent_fwd_q[lrsp_idx]);
  wire lrsp_wbev_ok = (ent_wb[lrsp_idx] && ent_sent_q[lrsp_idx]) || ent_evict[lrsp_idx];
  wire lrsp_ok = (lrsp_op == MCB_LOP_COMP) && ({1'b0, lrsp_txnid} < ENTRIES_ID) && ent_valid_q[lrsp_idx] &&
      (lrsp_read_ok || lrsp_wbev_ok);
  wire lrsp_fire = lrx_rsp_valid && !lrsp_drop && lrsp_ok && cmp_in_ready && ackb_in_ready;
  wire lrsp_bad = lrx_rsp_valid && !lrsp_drop && !lrsp_ok;
  assign lrx_rsp_ready = lrsp_drop || !lrsp_ok || (cmp_in_ready && ackb_in_ready);
  wire comp_read = lrsp_fire && ent_read[lrsp_idx];
  wire comp_wbev = lrsp_fire && !ent_read[lrsp_idx];

  // The die CompAck path retires an entry whose Comp arrives in the same cycle
  wire comp_retire = comp_read && ent_ack_q[lrsp_idx];

  // Die CompAck
  wire in_ack = (trk_rsp_in_opcode == MCB_DRSP_COMP_ACK);
  wire in_snp_resp = (trk_rsp_in_opcode == MCB_DRSP_SNP_RESP);
  wire [EW-1:0] ack_idx = trk_rsp_in_txnid[EW-1:0];
  wire acka_in_ready;
  wire ack_ok = ({1'b0, trk_rsp_in_txnid} < ENTRIES_ID) && ent_valid_q[ack_idx] && ent_read[ack_idx] &&
      ent_data_q[ack_idx] && !ent_ack_q[ack_idx];
  wire ack_fire = trk_rsp_in_valid && in_ack && ack_ok && acka_in_ready;
  wire ack_bad = trk_rsp_in_valid && in_ack && !ack_ok;
  wire rsp_other_bad = trk_rsp_in_valid && !in_ack && !in_snp_resp;
  wire comp_same = comp_read && (lrsp_idx == ack_idx);
  wire ack_retire = ack_fire && (!ent_fwd_q[ack_idx] || ent_comp_q[ack_idx] || comp_same);
  wire [TXNID_W-1:0] ack_dbid = comp_same ? lrsp_dbid : ent_dbid_q[ack_idx];
  wire rsnp_rsp_ready;
  assign trk_rsp_in_ready = in_ack ? (!ack_ok || acka_in_ready) : in_snp_resp ? rsnp_rsp_ready :
      1'b1;

  // CompAck queues to the homes
  wire             acka_valid;
  wire             acka_pop;
  wire [ACK_W-1:0] acka_data;
  wire             ackb_valid;
  wire             ackb_pop;
  wire [ACK_W-1:0] ackb_data;

  mcb_fifo #(
      .WIDTH(ACK_W),
      .DEPTH(4)
  ) u_acka_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ack_retire),
      .in_ready (acka_in_ready),
      .in_data  ({ent_link_q[ack_idx], ack_dbid}),
      .out_valid(acka_valid),
      .out_ready(acka_pop),
      .out_data (acka_data),
      .count    (acka_count)
  );

  mcb_fifo #(
      .WIDTH(ACK_W),
      .DEPTH(4)
  ) u_ackb_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (comp_retire),
      .in_ready (ackb_in_ready),
      .in_data  ({ent_link_q[lrsp_idx], lrsp_dbid}),
      .out_valid(ackb_valid),
      .out_ready(ackb_pop),
      .out_data (ackb_data),
      .count    (ackb_count)
  );

  wire [HDR_W-1:0] acka_hdr = make_hdr(
      MCB_LOP_COMP_ACK, cfg_socket_id, acka_data[TXNID_W-1:0], {LINE_W{1'b0}}
  );
  wire [HDR_W-1:0] ackb_hdr = make_hdr(
      MCB_LOP_COMP_ACK, cfg_socket_id, ackb_data[TXNID_W-1:0], {LINE_W{1'b0}}
  );

  // Link-down completion
  reg [ENTRIES-1:0] down_need;

  always @* begin : down_scan
    integer e;
    for (e = 0; e < ENTRIES; e = e + 1) begin
      down_need[e] = ent_valid_q[e] && ent_down[e] && (
          (ent_read[e] && !ent_data_q[e]) ||
          (ent_read[e] && ent_fwd_q[e] && !ent_comp_q[e]) ||
          (ent_wb[e] && ent_wd_q[e]) || ent_evict[e]);
    end
  end

  wire down_valid;
  wire [EW-1:0] down_idx;
  wire          down_take = down_valid && !ldat_fire && !lrsp_fire && cdat_in_ready &&
      cmp_in_ready && !(ack_fire && (ack_idx == down_idx));
  wire down_read_data = down_take && ent_read[down_idx] && !ent_data_q[down_idx];
  wire down_read_fwd = down_take && ent_read[down_idx] && ent_data_q[down_idx];
  wire down_comp = down_take && !ent_read[down_idx];
  wire down_retire = down_comp || (down_read_fwd && ent_ack_q[down_idx]);

  mcb_out_tracker_pick #(
      .N    (ENTRIES),
      .IDX_W(EW)
  ) u_down_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (down_need),
      .take      (down_take),
      .pick_valid(down_valid),
      .pick_idx  (down_idx)
  );

  // CompData to the die, from the link or an error completion
  assign cdat_in_valid = ldat_fire || down_read_data;
  assign cdat_in_data = ldat_fire ? {
    MCB_DDAT_COMP_DATA,
    ent_txnid_q[ldat_idx],
    {{(TXNID_W - EW) {1'b0}}, ldat_idx},
    lrx_dat_hdr[MCB_HDR_STATE_LSB+:2],
    1'b0,
    lrx_dat_hdr[MCB_HDR_ERR_BIT],
    lrx_dat_data
  } : {
    MCB_DDAT_COMP_DATA,
    ent_txnid_q[down_idx],
    {{(TXNID_W - EW) {1'b0}}, down_idx},
    MCB_STATE_I,
    1'b0,
    1'b1,
    {DATA_W{1'b0}}
  };

  // Comp to the die for WriteBack and Evict
  assign cmp_in_valid = comp_wbev || down_comp;
  assign cmp_in_data = comp_wbev ? {
    MCB_DRSP_COMP,
    ent_txnid_q[lrsp_idx],
    {{(TXNID_W - EW) {1'b0}}, lrsp_idx},
    MCB_STATE_I,
    lrx_rsp_hdr[MCB_HDR_ERR_BIT]
  } : {
    MCB_DRSP_COMP, ent_txnid_q[down_idx], {{(TXNID_W - EW) {1'b0}}, down_idx}, MCB_STATE_I, 1'b1
  };

  // Retire events
  wire [   RETIRES-1:0] retire_valid = {down_retire, comp_retire || comp_wbev, ack_retire};
  wire [RETIRES*EW-1:0] retire_idx = {down_idx, lrsp_idx, ack_idx};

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
          ent_answered_q[e] <= 1'b0;
        end else begin
          if (wd_fire && (wd_idx == e[EW-1:0])) begin
            ent_wd_q[e] <= 1'b1;
          end
          if (wb_rd_grant && (wbq_idx == e[EW-1:0])) begin
            ent_sent_q[e] <= 1'b1;
          end
          if (ldat_fire && (ldat_idx == e[EW-1:0])) begin
            ent_data_q[e] <= 1'b1;
            ent_fwd_q[e]  <= ldat_fwd;
          end
          if (comp_read && (lrsp_idx == e[EW-1:0])) begin
            ent_comp_q[e] <= 1'b1;
          end
          if (ack_fire && (ack_idx == e[EW-1:0])) begin
            ent_ack_q[e] <= 1'b1;
          end
          if (lb_rd_grant && (lb_rd_idx == e[EW-1:0])) begin
            ent_answered_q[e] <= 1'b1;
          end
          if ((down_read_data || down_read_fwd) && (down_idx == e[EW-1:0])) begin
            ent_data_q[e] <= 1'b1;
            ent_fwd_q[e]  <= 1'b0;
          end
          if ((retire_valid[0] && (ack_idx == e[EW-1:0])) ||
              (retire_valid[1] && (lrsp_idx == e[EW-1:0])) ||
              (retire_valid[2] && (down_idx == e[EW-1:0]))) begin
            ent_valid_q[e] <= 1'b0;
          end
        end
      end
    end
  end

  // Entry fields
  always @(posedge clk) begin
    if (alloc_fire) begin
      ent_line_q[free_idx*LINE_W+:LINE_W] <= req_line;
      ent_op_q[free_idx] <= trk_req_opcode;
      ent_txnid_q[free_idx] <= trk_req_txnid;
      ent_link_q[free_idx] <= trk_req_link;
    end
    if (ldat_fire && !ldat_fwd) begin
      ent_dbid_q[ldat_idx] <= lrx_dat_hdr[MCB_HDR_DBID_LSB+:10];
    end
    if (comp_read) begin
      ent_dbid_q[lrsp_idx] <= lrsp_dbid;
    end
  end

  // Remote-snoop table
  wire [ENTRIES-1:0] ent_partial = ent_read & (ent_data_q | ent_comp_q);
  wire               rsnp_rsp_valid;
  wire               rsnp_rsp_pop;
  wire [  HDR_W-1:0] rsnp_rsp_hdr;
  wire [        1:0] rsnp_rsp_link;
  wire               rsnp_err_valid;
  wire [       47:0] rsnp_err_addr;
  wire [        9:0] rsnp_err_id;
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
      .lrx_snp_hdr       (lrx_snp_hdr),
      .lrx_snp_link      (lrx_snp_link),
      .ent_valid         (ent_valid_q),
      .ent_line          (ent_line_q),
      .ent_wb            (ent_wb),
      .ent_evict         (ent_evict),
      .ent_wd            (ent_wd_q),
      .ent_partial       (ent_partial),
      .ent_answered      (ent_answered_q),
      .wd_event_valid    (wd_fire),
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
      .lb_rd_data        (ram_rdata),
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
  mcb_out_tracker_merge #(
      .N(3),
      .W(HDR_W + 2)
  ) u_rsp_merge (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid({rsnp_rsp_valid, ackb_valid, acka_valid}),
      .in_ready({rsnp_rsp_pop, ackb_pop, acka_pop}),
      .in_data({
        rsnp_rsp_link,
        rsnp_rsp_hdr,
        ackb_data[ACK_W-1:TXNID_W],
        ackb_hdr,
        acka_data[ACK_W-1:TXNID_W],
        acka_hdr
      }),
      .out_valid(ltx_rsp_valid),
      .out_ready(ltx_rsp_ready),
      .out_data({ltx_rsp_link, ltx_rsp_hdr})
  );

  // Report unexpected messages
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid <= 1'b0;
      err_kind  <= MCB_ERR_NONE;
      err_addr  <= 48'd0;
      err_id    <= 10'd0;
      err_link  <= 2'd0;
    end else begin
      err_valid <= ldat_bad || lrsp_bad || ack_bad || rsp_other_bad || wd_bad || dat_other_bad ||
          rsnp_err_valid;
      err_kind <= MCB_ERR_PROTOCOL;
      if (ldat_bad) begin
        err_addr <= 48'd0;
        err_id   <= ldat_txnid;
        err_link <= lrx_dat_link;
      end else if (lrsp_bad) begin
        err_addr <= 48'd0;
        err_id   <= lrsp_txnid;
        err_link <= lrx_rsp_link;
      end else if (ack_bad || rsp_other_bad) begin
        err_addr <= 48'd0;
        err_id   <= trk_rsp_in_txnid;
        err_link <= 2'd0;
      end else if (wd_bad || dat_other_bad) begin
        err_addr <= 48'd0;
        err_id   <= trk_dat_in_txnid;
        err_link <= 2'd0;
      end else if (rsnp_err_valid) begin
        err_addr <= rsnp_err_addr;
        err_id   <= rsnp_err_id;
        err_link <= rsnp_err_link;
      end
    end
  end

endmodule
