// Tracker completions

module mcb_out_tracker_comp #(
    parameter integer NUM_LINKS = 1,
    parameter integer ENTRIES   = 128,
    parameter integer EW        = $clog2(ENTRIES),
    parameter integer RETIRES   = 4
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire [          1:0] cfg_socket_id,
    input wire [NUM_LINKS-1:0] link_down,

    // Entries
    input wire [ENTRIES-1:0] ent_valid,
    input wire [ENTRIES-1:0] ent_read,
    input wire [ENTRIES-1:0] ent_wb,
    input wire [ENTRIES-1:0] ent_sent,
    input wire [ENTRIES-1:0] ent_data,
    input wire [ENTRIES-1:0] ent_comp,
    input wire [ENTRIES-1:0] ent_fwd,
    input wire [ENTRIES-1:0] ent_ack,
    input wire [ENTRIES-1:0] ent_hold,
    input wire [ENTRIES-1:0] down_need,
    input wire [ENTRIES-1:0] ent_down,

    // WriteBacks completed here, whose data the die has given away
    input wire                  local_comp_valid,
    input wire [        EW-1:0] local_comp_idx,
    input wire [ENTRIES*10-1:0] ent_txnid,
    input wire [ ENTRIES*2-1:0] ent_link,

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

    // Die CompAck
    input  wire       ack_valid,
    output wire       ack_ready,
    input  wire [9:0] ack_txnid,

    // Comps the die has taken from die_rsp_out
    input wire       die_comp_valid,
    input wire [9:0] die_comp_dbid,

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

    // CompAcks to the homes
    output wire         acka_valid,
    input  wire         acka_ready,
    output wire [129:0] acka_msg,
    output wire         ackb_valid,
    input  wire         ackb_ready,
    output wire [129:0] ackb_msg,

    // Entry events
    output wire                  ldat_fire,
    output wire [        EW-1:0] ldat_idx,
    output wire                  ldat_fwd,
    output wire                  ldat_stray,
    output wire                  comp_read,
    output wire                  comp_lost,
    output wire                  comp_wbev,
    output wire [        EW-1:0] lrsp_idx,
    output wire                  ack_fire,
    output wire [        EW-1:0] ack_idx,
    output wire                  down_data,
    output wire [        EW-1:0] down_idx,
    output wire                  down_comp,
    output wire [   RETIRES-1:0] retire_valid,
    output wire [RETIRES*EW-1:0] retire_idx,

    // Reads whose Comp names a forwarder behind a link that is DOWN
    output reg [ENTRIES-1:0] ent_fwd_down,

    // Unexpected messages
    output wire ldat_bad,
    output wire lrsp_bad,
    output wire ack_bad
);

  // Shared include files define more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "mcb_defs.vh"
  `include "mcb_flit.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "mcb_out_tracker_hdr.vh"

  localparam integer LINE_W = MCB_LINE_ADDR_W;
  localparam integer DATA_W = MCB_LINE_W;
  localparam integer HDR_W = MCB_SLOT_W;
  localparam integer TXNID_W = MCB_TXNID_W;
  localparam [10:0] ENTRIES_ID = ENTRIES[10:0];
  localparam integer ACK_W = TXNID_W + 2;
  localparam integer CMP_W = 2 + 2 * TXNID_W + 2 + 1;
  localparam integer CDAT_W = 2 + 2 * TXNID_W + 2 + 2 + DATA_W;

  // DBID of each read, from its CompData or Comp, and the forwarder link that its Comp names
  reg [ENTRIES*TXNID_W-1:0] ent_dbid_q;
  reg [      ENTRIES*2-1:0] ent_fwd_link_q;

  always @* begin : fwd_down
    integer e;
    integer l;
    for (e = 0; e < ENTRIES; e = e + 1) begin
      ent_fwd_down[e] = 1'b0;
      for (l = 0; l < NUM_LINKS; l = l + 1) begin
        ent_fwd_down[e] = ent_fwd_down[e] || (link_down[l] && (ent_fwd_link_q[e*2+:2] == l[1:0]));
      end
    end
  end

  // Entry selects of the message indices
  wire [ENTRIES-1:0] ldat_sel;
  wire [ENTRIES-1:0] lrsp_sel;
  wire [ENTRIES-1:0] ack_sel;
  wire [ENTRIES-1:0] down_sel;

  mcb_decode #(
      .N      (ENTRIES),
      .INDEX_W(EW)
  ) u_ldat_decode (
      .index (ldat_idx),
      .onehot(ldat_sel)
  );

  mcb_decode #(
      .N      (ENTRIES),
      .INDEX_W(EW)
  ) u_lrsp_decode (
      .index (lrsp_idx),
      .onehot(lrsp_sel)
  );

  mcb_decode #(
      .N      (ENTRIES),
      .INDEX_W(EW)
  ) u_ack_decode (
      .index (ack_idx),
      .onehot(ack_sel)
  );

  mcb_decode #(
      .N      (ENTRIES),
      .INDEX_W(EW)
  ) u_down_decode (
      .index (down_idx),
      .onehot(down_sel)
  );

  wire [ENTRIES-1:0] local_sel;

  mcb_decode #(
      .N      (ENTRIES),
      .INDEX_W(EW)
  ) u_local_decode (
      .index (local_comp_idx),
      .onehot(local_sel)
  );

  // Die output registers
  wire              cdat_in_valid;
  wire              cdat_in_ready;
  wire [CDAT_W-1:0] cdat_in_data;
  wire              cmp_in_valid;
  wire              cmp_in_ready;
  wire [ CMP_W-1:0] cmp_in_data;

  /* verilator lint_off PINCONNECTEMPTY */
  mcb_skid #(
      .WIDTH(CDAT_W)
  ) u_dat_out_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(cdat_in_valid),
      .in_hold(1'b0),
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
      }),
      .out_next_data()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  /* verilator lint_off PINCONNECTEMPTY */
  mcb_skid #(
      .WIDTH(CMP_W)
  ) u_rsp_out_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(cmp_in_valid),
      .in_hold(1'b0),
      .in_ready(cmp_in_ready),
      .in_data(cmp_in_data),
      .out_valid(trk_rsp_out_valid),
      .out_ready(trk_rsp_out_ready),
      .out_data({
        trk_rsp_out_opcode, trk_rsp_out_txnid, trk_rsp_out_dbid, trk_rsp_out_state, trk_rsp_out_err
      }),
      .out_next_data()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Link CompData
  wire [4:0] ldat_op = lrx_dat_hdr[MCB_HDR_OP_LSB+:5];
  wire [9:0] ldat_txnid = lrx_dat_hdr[MCB_HDR_TXNID_LSB+:10];
  reg        ldat_drop;

  assign ldat_idx = ldat_txnid[EW-1:0];
  assign ldat_fwd = lrx_dat_hdr[MCB_HDR_FWD_BIT];

  always @* begin : ldat_down
    integer l;
    ldat_drop = 1'b0;
    for (l = 0; l < NUM_LINKS; l = l + 1) begin
      ldat_drop = ldat_drop || (link_down[l] && (lrx_dat_link == l[1:0]));
    end
  end

  // Data after the home's Comp must come forwarded from the socket that the Comp named
  wire [1:0] ldat_fwd_link;

  mcb_onehot_mux #(
      .N    (ENTRIES),
      .WIDTH(2)
  ) u_ldat_fwd_link_mux (
      .select  (ldat_sel),
      .in_data (ent_fwd_link_q),
      .out_data(ldat_fwd_link)
  );

  wire ldat_id_ok = (ldat_op == MCB_LOP_COMP_DATA) && ({1'b0, ldat_txnid} < ENTRIES_ID);
  wire ldat_from_fwd = ldat_fwd && (lrx_dat_link == ldat_fwd_link);
  wire ldat_ok = ldat_id_ok && (|(ent_valid & ldat_sel)) && (|(ent_read & ldat_sel)) &&
      !(|(ent_data & ldat_sel)) && (!(|(ent_comp & ldat_sel)) || ldat_from_fwd);

  // Forwarded data for a read already completed by link-down is dropped, and it ends the hold
  wire ldat_late = ldat_id_ok && ldat_fwd && (|(ent_hold & ldat_sel));
  assign ldat_stray = lrx_dat_valid && !ldat_drop && ldat_late;
  assign ldat_fire = lrx_dat_valid && !ldat_drop && !ldat_late && ldat_ok && cdat_in_ready;
  assign ldat_bad = lrx_dat_valid && !ldat_drop && !ldat_late && !ldat_ok;
  assign lrx_dat_ready = ldat_drop || ldat_late || !ldat_ok || cdat_in_ready;

  // Link Comp
  wire [4:0] lrsp_op = lrx_rsp_hdr[MCB_HDR_OP_LSB+:5];
  wire [9:0] lrsp_txnid = lrx_rsp_hdr[MCB_HDR_TXNID_LSB+:10];
  wire [9:0] lrsp_dbid = lrx_rsp_hdr[MCB_HDR_DBID_LSB+:10];
  wire       ackb_in_ready;
  reg        lrsp_drop;

  assign lrsp_idx = lrsp_txnid[EW-1:0];

  always @* begin : lrsp_down
    integer l;
    lrsp_drop = 1'b0;
    for (l = 0; l < NUM_LINKS; l = l + 1) begin
      lrsp_drop = lrsp_drop || (link_down[l] && (lrx_rsp_link == l[1:0]));
    end
  end

  wire [1:0] lrsp_fwd_socket = lrx_rsp_hdr[MCB_HDR_FWD_SOCKET_LSB+:2];
  wire [1:0] lrsp_fwd_link = socket_link(lrsp_fwd_socket, cfg_socket_id);
  wire lrsp_names_fwd = (lrsp_fwd_socket != cfg_socket_id) && ({1'b0, lrsp_fwd_link} < NUM_LINKS[2:0]) &&
      (lrsp_fwd_link != lrx_rsp_link);
  wire lrsp_read_ok = (|(ent_read & lrsp_sel)) && !(|(ent_comp & lrsp_sel)) &&
      ((|(ent_data & lrsp_sel)) ? (|(ent_fwd & lrsp_sel)) : lrsp_names_fwd);
  wire lrsp_wbev_ok = !(|(ent_comp & lrsp_sel)) &&
      (((|(ent_wb & lrsp_sel)) && (|(ent_sent & lrsp_sel))) ||
      (!(|(ent_read & lrsp_sel)) && !(|(ent_wb & lrsp_sel))));
  wire lrsp_ok = (lrsp_op == MCB_LOP_COMP) && ({1'b0, lrsp_txnid} < ENTRIES_ID) &&
      (|(ent_valid & lrsp_sel)) && (lrsp_read_ok || lrsp_wbev_ok);
  // Take every Comp at once and record it in its entry, so a remote snoop never meets a Comp
  // that waits at this input
  wire lrsp_fire = lrx_rsp_valid && !lrsp_drop && lrsp_ok;
  assign lrsp_bad = lrx_rsp_valid && !lrsp_drop && !lrsp_ok;
  assign lrx_rsp_ready = 1'b1;
  assign comp_read = lrsp_fire && (|(ent_read & lrsp_sel));
  assign comp_wbev = lrsp_fire && !(|(ent_read & lrsp_sel));

  // Die CompAck
  wire acka_in_ready;
  wire ack_ok = ({1'b0, ack_txnid} < ENTRIES_ID) && (|(ent_valid & ack_sel)) && (|(ent_read & ack_sel)) &&
      (|(ent_data & ack_sel)) && !(|(ent_ack & ack_sel));
  assign ack_idx   = ack_txnid[EW-1:0];
  assign ack_fire  = ack_valid && ack_ok && acka_in_ready;
  assign ack_bad   = ack_valid && !ack_ok;
  assign ack_ready = !ack_ok || acka_in_ready;
  wire comp_same = comp_read && (lrsp_idx == ack_idx);
  wire ack_retire = ack_fire && (!(|(ent_fwd & ack_sel)) || (|(ent_comp & ack_sel)) || comp_same);
  wire [1:0] ack_link;
  wire [TXNID_W-1:0] ack_dbid_q;
  reg [ENTRIES*(TXNID_W+2)-1:0] ack_view;

  always @* begin : ack_fields
    integer e;
    for (e = 0; e < ENTRIES; e = e + 1) begin
      ack_view[e*(TXNID_W+2)+:TXNID_W+2] = {ent_link[e*2+:2], ent_dbid_q[e*TXNID_W+:TXNID_W]};
    end
  end

  mcb_onehot_mux #(
      .N    (ENTRIES),
      .WIDTH(TXNID_W + 2)
  ) u_ack_mux (
      .select  (ack_sel),
      .in_data (ack_view),
      .out_data({ack_link, ack_dbid_q})
  );

  wire [TXNID_W-1:0] ack_dbid = comp_same ? lrsp_dbid : ack_dbid_q;

  // Reads whose Comp came after the die's CompAck owe the home a CompAck
  wire [ENTRIES-1:0] owe_ack = ent_valid & ent_read & ent_ack & ent_comp;
  wire               owe_ack_valid;
  wire [     EW-1:0] owe_ack_idx;
  wire [ENTRIES-1:0] owe_ack_sel;
  wire               owe_ack_take = owe_ack_valid && ackb_in_ready;
  wire [        1:0] owe_ack_link;
  wire [TXNID_W-1:0] owe_ack_dbid;

  /* verilator lint_off PINCONNECTEMPTY */
  // The load outputs are for callers that act in the pick cycle
  mcb_rr_pick #(
      .N      (ENTRIES),
      .INDEX_W(EW)
  ) u_owe_ack_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .request   (owe_ack),
      .take      (owe_ack_take),
      .load      (),
      .load_index(),
      .pick_valid(owe_ack_valid),
      .pick_index(owe_ack_idx)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  mcb_decode #(
      .N      (ENTRIES),
      .INDEX_W(EW)
  ) u_owe_ack_decode (
      .index (owe_ack_idx),
      .onehot(owe_ack_sel)
  );

  mcb_onehot_mux #(
      .N    (ENTRIES),
      .WIDTH(TXNID_W + 2)
  ) u_owe_ack_mux (
      .select  (owe_ack_sel),
      .in_data (ack_view),
      .out_data({owe_ack_link, owe_ack_dbid})
  );

  // CompAck queues to the homes
  wire [ACK_W-1:0] acka_data;
  wire [ACK_W-1:0] ackb_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // Queue levels are watched by the bound checker only
  wire [      2:0] acka_count;
  wire [      2:0] ackb_count;
  /* verilator lint_on UNUSEDSIGNAL */

  mcb_fifo #(
      .WIDTH(ACK_W),
      .DEPTH(4)
  ) u_acka_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ack_retire),
      .in_ready (acka_in_ready),
      .in_data  ({ack_link, ack_dbid}),
      .out_valid(acka_valid),
      .out_ready(acka_ready),
      .out_data (acka_data),
      .count    (acka_count)
  );

  mcb_fifo #(
      .WIDTH(ACK_W),
      .DEPTH(4)
  ) u_ackb_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (owe_ack_take),
      .in_ready (ackb_in_ready),
      .in_data  ({owe_ack_link, owe_ack_dbid}),
      .out_valid(ackb_valid),
      .out_ready(ackb_ready),
      .out_data (ackb_data),
      .count    (ackb_count)
  );

  // CompAck header with its link
  function automatic [HDR_W+1:0] ack_msg;
    input [ACK_W-1:0] data;
    input [1:0] src;
    begin
      ack_msg = {
        data[ACK_W-1:TXNID_W],
        tracker_hdr(
            MCB_LOP_COMP_ACK, MCB_STATE_I, 1'b0, 1'b0, src, data[TXNID_W-1:0], {LINE_W{1'b0}}
        )
      };
    end
  endfunction

  assign acka_msg = ack_msg(acka_data, cfg_socket_id);
  assign ackb_msg = ack_msg(ackb_data, cfg_socket_id);

  // Link-down completion. Other events can finish a picked entry, so the held pick is checked again.
  wire down_held;
  wire down_valid = down_held && (|(down_need & down_sel));
  wire owe_comp_take;
  wire down_take = down_valid && !ldat_fire && !lrsp_fire && !owe_comp_take && cdat_in_ready &&
      cmp_in_ready && !(ack_fire && (ack_idx == down_idx));
  wire down_read_data = down_take && (|(ent_read & down_sel)) && !(|(ent_data & down_sel));
  wire down_read_fwd = down_take && (|(ent_read & down_sel)) && (|(ent_data & down_sel));
  assign down_comp = down_take && !(|(ent_read & down_sel));
  wire down_retire = down_read_fwd && (|(ent_ack & down_sel));

  /* verilator lint_off PINCONNECTEMPTY */
  // The load outputs are for callers that act in the pick cycle
  mcb_rr_pick #(
      .N      (ENTRIES),
      .INDEX_W(EW),
      .RECHECK(1)
  ) u_down_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .request   (down_need),
      .take      (down_take),
      .load      (),
      .load_index(),
      .pick_valid(down_held),
      .pick_index(down_idx)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign down_data = down_read_data || down_read_fwd;

  // Keep each home Comp for a WriteBack or Evict in its entry while the die output is busy. A
  // local Comp always waits here, so it never competes with the home's Comp for the direct path.
  reg  [ENTRIES-1:0] owe_comp_q;
  reg  [ENTRIES-1:0] owe_local_q;
  reg  [ENTRIES-1:0] owe_err_q;
  wire               owe_comp_valid;
  wire [     EW-1:0] owe_comp_idx;
  wire [ENTRIES-1:0] owe_comp_sel;
  wire               lrsp_err = lrx_rsp_hdr[MCB_HDR_ERR_BIT];

  // A read's Comp with fwd and err names a forwarder that the home has lost
  assign comp_lost = comp_read && lrx_rsp_hdr[MCB_HDR_FWD_BIT] && lrsp_err;

  // Send a new Comp straight on only when no kept Comp waits
  assign owe_comp_take = owe_comp_valid && cmp_in_ready;
  wire comp_direct = comp_wbev && cmp_in_ready && !owe_comp_valid;
  wire comp_keep = comp_wbev && !comp_direct;

  /* verilator lint_off PINCONNECTEMPTY */
  // The load outputs are for callers that act in the pick cycle
  mcb_rr_pick #(
      .N      (ENTRIES),
      .INDEX_W(EW)
  ) u_owe_comp_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .request   (owe_comp_q),
      .take      (owe_comp_take),
      .load      (),
      .load_index(),
      .pick_valid(owe_comp_valid),
      .pick_index(owe_comp_idx)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  mcb_decode #(
      .N      (ENTRIES),
      .INDEX_W(EW)
  ) u_owe_comp_decode (
      .index (owe_comp_idx),
      .onehot(owe_comp_sel)
  );

  always @(posedge clk or negedge rst_n) begin : owe_flags
    integer e;
    if (!rst_n) begin
      owe_comp_q  <= {ENTRIES{1'b0}};
      owe_local_q <= {ENTRIES{1'b0}};
    end else begin
      for (e = 0; e < ENTRIES; e = e + 1) begin
        if ((comp_keep && lrsp_sel[e]) || (local_comp_valid && local_sel[e])) begin
          owe_comp_q[e]  <= 1'b1;
          owe_local_q[e] <= local_comp_valid && local_sel[e];
        end else if (owe_comp_take && owe_comp_sel[e]) begin
          owe_comp_q[e]  <= 1'b0;
          owe_local_q[e] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin : owe_errs
    integer e;
    for (e = 0; e < ENTRIES; e = e + 1) begin
      if (comp_keep && lrsp_sel[e]) begin
        owe_err_q[e] <= lrsp_err;
      end else if (local_comp_valid && local_sel[e]) begin
        owe_err_q[e] <= 1'b0;
      end
    end
  end

  // A local Comp takes err from its link at the take, because the die answer that carried the
  // data may have been lost with a link that has gone DOWN since. DOWN lasts until reset.
  wire [ENTRIES-1:0] owe_err = owe_err_q | (owe_local_q & ent_down);

  // One txnid select serves each die output, because its sources never share a cycle
  wire [EW-1:0] cdat_idx = ldat_fire ? ldat_idx : down_idx;
  wire [EW-1:0] cmp_idx = owe_comp_take ? owe_comp_idx : comp_direct ? lrsp_idx : down_idx;
  wire [ENTRIES-1:0] cdat_sel = ldat_fire ? ldat_sel : down_sel;
  wire [ENTRIES-1:0] cmp_sel = owe_comp_take ? owe_comp_sel : comp_direct ? lrsp_sel : down_sel;
  wire cmp_err = owe_comp_take ? (|(owe_err & owe_comp_sel)) : comp_direct ? lrsp_err : 1'b1;
  wire [TXNID_W-1:0] cdat_txnid;
  wire [TXNID_W-1:0] cmp_txnid;

  mcb_onehot_mux #(
      .N    (ENTRIES),
      .WIDTH(TXNID_W)
  ) u_cdat_mux (
      .select  (cdat_sel),
      .in_data (ent_txnid),
      .out_data(cdat_txnid)
  );

  mcb_onehot_mux #(
      .N    (ENTRIES),
      .WIDTH(TXNID_W)
  ) u_cmp_mux (
      .select  (cmp_sel),
      .in_data (ent_txnid),
      .out_data(cmp_txnid)
  );

  // CompData to the die, from the link or an error completion
  assign cdat_in_valid = ldat_fire || down_read_data;
  assign cdat_in_data = {
    MCB_DDAT_COMP_DATA,
    cdat_txnid,
    {{(TXNID_W - EW) {1'b0}}, cdat_idx},
    ldat_fire ? lrx_dat_hdr[MCB_HDR_STATE_LSB+:2] : MCB_STATE_I,
    1'b0,
    ldat_fire ? lrx_dat_hdr[MCB_HDR_ERR_BIT] : 1'b1,
    ldat_fire ? lrx_dat_data : {DATA_W{1'b0}}
  };

  // Comp to the die for WriteBack and Evict
  assign cmp_in_valid = owe_comp_take || comp_direct || down_comp;
  assign cmp_in_data = {
    MCB_DRSP_COMP, cmp_txnid, {{(TXNID_W - EW) {1'b0}}, cmp_idx}, MCB_STATE_I, cmp_err
  };

  // Register the die's take of a WriteBack or Evict Comp
  reg          done_valid_q;
  reg [EW-1:0] done_idx_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q <= 1'b0;
      done_idx_q   <= {EW{1'b0}};
    end else begin
      done_valid_q <= die_comp_valid && ({1'b0, die_comp_dbid} < ENTRIES_ID);
      done_idx_q   <= die_comp_dbid[EW-1:0];
    end
  end

  wire [ENTRIES-1:0] done_sel;

  mcb_decode #(
      .N      (ENTRIES),
      .INDEX_W(EW)
  ) u_done_decode (
      .index (done_idx_q),
      .onehot(done_sel)
  );

  // A WriteBack or Evict stays live until the die has its Comp, so remote snoops of the line
  // keep meeting it while the die would still answer them from its writeback buffer.
  wire done_retire = done_valid_q && (|(ent_valid & ~ent_read & ent_comp & done_sel));

  // Retire events
  assign retire_valid = {done_retire, down_retire, owe_ack_take, ack_retire};
  assign retire_idx   = {done_idx_q, down_idx, owe_ack_idx, ack_idx};

  // Keep each read's DBID for its CompAck, and the forwarder link of its Comp
  always @(posedge clk) begin : dbids
    integer e;
    for (e = 0; e < ENTRIES; e = e + 1) begin
      if (comp_read && lrsp_sel[e]) begin
        ent_dbid_q[e*TXNID_W+:TXNID_W] <= lrsp_dbid;
        ent_fwd_link_q[e*2+:2] <= lrsp_fwd_link;
      end else if (ldat_fire && !ldat_fwd && ldat_sel[e]) begin
        ent_dbid_q[e*TXNID_W+:TXNID_W] <= lrx_dat_hdr[MCB_HDR_DBID_LSB+:10];
      end
    end
  end

endmodule
