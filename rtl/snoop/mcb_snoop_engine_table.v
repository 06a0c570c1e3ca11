// Snoop table entries

module mcb_snoop_engine_table #(
    parameter integer NUM_LINKS = 1,
    parameter integer ENTRIES   = 64
) (
    input wire clk,
    input wire rst_n,

    // Allocation
    input wire                       alloc_valid,
    input wire [$clog2(ENTRIES)-1:0] alloc_idx,
    input wire                       alloc_local,
    input wire [               41:0] alloc_line,
    input wire [                9:0] alloc_txnid,
    input wire [                1:0] alloc_op,
    input wire [      NUM_LINKS-1:0] alloc_targets,
    input wire [                1:0] alloc_fwd_link,
    input wire [                9:0] alloc_fwd_txnid,

    // Retry of a held entry
    input wire                       retry_valid,
    input wire [$clog2(ENTRIES)-1:0] retry_idx,

    // Lookup decision
    input wire                       dec_valid,
    input wire [$clog2(ENTRIES)-1:0] dec_idx,
    input wire [                3:0] dec_state,
    input wire [      NUM_LINKS-1:0] dec_targets,
    input wire                       dec_set_targets,
    input wire [                2:0] dec_hold_kind,
    input wire [$clog2(ENTRIES)-1:0] dec_wait_idx,
    input wire                       dec_wake,
    input wire [      NUM_LINKS-1:0] dec_home,
    input wire                       dec_unforward,
    input wire                       dec_ordered,
    input wire                       dec_err,

    // Snoop sent
    input wire                       send_valid,
    input wire [$clog2(ENTRIES)-1:0] send_idx,
    input wire [      NUM_LINKS-1:0] send_bit,

    // SnpResp from a link
    input wire                       ans_rsp_valid,
    input wire [$clog2(ENTRIES)-1:0] ans_rsp_idx,
    input wire [      NUM_LINKS-1:0] ans_rsp_bit,
    input wire                       ans_rsp_kept,
    input wire                       ans_rsp_dirty,
    input wire                       ans_rsp_fwd,

    // SnpRespData from a link
    input wire                       ans_dat_valid,
    input wire [$clog2(ENTRIES)-1:0] ans_dat_idx,
    input wire [      NUM_LINKS-1:0] ans_dat_bit,
    input wire                       ans_dat_kept,
    input wire                       ans_dat_dirty,
    input wire                       ans_dat_write,

    // WriteBack data taken from the proxy
    input wire                       take_valid,
    input wire [$clog2(ENTRIES)-1:0] take_idx,

    // Output engines
    input wire                       upd_load_valid,
    input wire [$clog2(ENTRIES)-1:0] upd_load_idx,
    input wire                       upd_done_valid,
    input wire [$clog2(ENTRIES)-1:0] upd_done_idx,
    input wire                       rsp_load_valid,
    input wire [$clog2(ENTRIES)-1:0] rsp_load_idx,
    input wire                       fin_load_valid,
    input wire [$clog2(ENTRIES)-1:0] fin_load_idx,
    input wire                       free_rsp_valid,
    input wire [$clog2(ENTRIES)-1:0] free_rsp_idx,
    input wire                       free_dat_valid,
    input wire [$clog2(ENTRIES)-1:0] free_dat_idx,
    input wire                       free_done_valid,
    input wire [$clog2(ENTRIES)-1:0] free_done_idx,

    // Local snoop leaving the table, with the presence it cleared
    input wire                       retire_valid,
    input wire [$clog2(ENTRIES)-1:0] retire_idx,
    input wire [               41:0] retire_line,
    input wire [      NUM_LINKS-1:0] retire_clear,

    // The same, registered once, and the request the proxy offers
    input wire                 done_valid,
    input wire [         41:0] done_line,
    input wire [NUM_LINKS-1:0] done_clear,
    input wire                 req_valid,
    input wire [         41:0] req_line,

    // Wake-up events
    input wire        busy_end_valid,
    input wire [41:0] busy_end_line,
    input wire        take_free,
    input wire        grant_free_valid,
    input wire [41:0] grant_free_line,
    input wire        wb_done_valid,
    input wire [41:0] wb_done_line,
    input wire        release_valid,
    input wire [41:0] release_line,

    // Lost sockets
    input wire [NUM_LINKS-1:0] down_q,
    input wire                 down_rise,

    // Entry fields
    output wire [        ENTRIES*4-1:0] ent_state,
    output wire [          ENTRIES-1:0] ent_local,
    output wire [       ENTRIES*42-1:0] ent_line,
    output wire [       ENTRIES*10-1:0] ent_txnid,
    output wire [        ENTRIES*2-1:0] ent_op,
    output wire [ENTRIES*NUM_LINKS-1:0] ent_targets,
    output wire [ENTRIES*NUM_LINKS-1:0] ent_send_left,
    output wire [ENTRIES*NUM_LINKS-1:0] ent_pending,
    output wire [ENTRIES*NUM_LINKS-1:0] ent_kept,
    output wire [          ENTRIES-1:0] ent_data,
    output wire [          ENTRIES-1:0] ent_dirty,
    output wire [          ENTRIES-1:0] ent_any_dirty,
    output wire [ENTRIES*NUM_LINKS-1:0] ent_fwd_from,
    output wire [ENTRIES*NUM_LINKS-1:0] ent_home,
    output wire [        ENTRIES*2-1:0] ent_fwd_link,
    output wire [       ENTRIES*10-1:0] ent_fwd_txnid,
    output wire [          ENTRIES-1:0] ent_wake,
    output wire [          ENTRIES-1:0] ent_ordered,
    output wire [          ENTRIES-1:0] ent_err
);

  localparam integer IdxW = $clog2(ENTRIES);
  localparam integer PW = NUM_LINKS;
  localparam integer LineW = 42;

  // Entry states
  localparam [3:0] StFree = 4'd0;
  localparam [3:0] StLookup = 4'd1;
  localparam [3:0] StHold = 4'd2;
  localparam [3:0] StOut = 4'd4;
  localparam [3:0] StUpdate = 4'd5;
  localparam [3:0] StUpdBusy = 4'd6;
  localparam [3:0] StAnsRsp = 4'd7;
  localparam [3:0] StAnsDat = 4'd8;
  localparam [3:0] StDone = 4'd9;
  localparam [3:0] StSending = 4'd10;
  localparam [3:0] StRetire = 4'd11;

  // Hold reasons
  localparam [2:0] HoldBusy = 3'd0;
  localparam [2:0] HoldEntry = 3'd1;
  localparam [2:0] HoldGrant = 3'd2;
  localparam [2:0] HoldWb = 3'd3;
  localparam [2:0] HoldTake = 3'd4;
  localparam [2:0] HoldWrite = 3'd5;

  // Proxy request kinds
  localparam [1:0] KindSharedFwd = 2'd1;
  localparam [1:0] KindUnique = 2'd2;
  localparam [1:0] KindUniqueFwd = 2'd3;

  // Collect the presence that leaving local snoops clear while the proxy offers a
  // back-invalidation or a remote phase of their line. The proxy drops a clear from its entries
  // two cycles after the snoop leaves, so an offer loaded before then still carries the socket.
  reg done_late_valid_q;
  reg [LineW-1:0] done_late_line_q;
  reg [PW-1:0] done_late_clear_q;
  reg [PW-1:0] req_drop_q;
  reg req_passed_q;

  wire retire_req = retire_valid && (retire_line == req_line);
  wire done_req = done_valid && (done_line == req_line);
  wire done_late_req = done_late_valid_q && (done_late_line_q == req_line);
  wire [PW-1:0] req_drop_new = (retire_req ? retire_clear : {PW{1'b0}}) |
      (done_req ? done_clear : {PW{1'b0}}) | (done_late_req ? done_late_clear_q : {PW{1'b0}});
  wire [PW-1:0] req_drop = req_valid ? (req_drop_q | req_drop_new) : {PW{1'b0}};
  // A local snoop that left in the same window may have downgraded the owner
  wire req_passed = req_valid && (req_passed_q || retire_req || done_req || done_late_req);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_late_valid_q <= 1'b0;
      done_late_line_q  <= {LineW{1'b0}};
      done_late_clear_q <= {PW{1'b0}};
      req_drop_q        <= {PW{1'b0}};
      req_passed_q      <= 1'b0;
    end else begin
      done_late_valid_q <= done_valid;
      done_late_line_q  <= done_line;
      done_late_clear_q <= done_clear;
      req_drop_q        <= (alloc_valid && !alloc_local) ? {PW{1'b0}} : req_drop;
      req_passed_q      <= !(alloc_valid && !alloc_local) && req_passed;
    end
  end

  wire [PW-1:0] alloc_drop = alloc_local ? {PW{1'b0}} : req_drop;
  wire [1:0] alloc_kind = (!alloc_local && req_passed && (alloc_op == KindUniqueFwd)) ? KindUnique :
      alloc_op;

  // Entries another held entry can wait for
  wire [ENTRIES-1:0] rel_free;
  wire [ENTRIES-1:0] rel_idle;

  genvar e;
  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_entry
      localparam [IdxW-1:0] Me = e;

      reg [3:0] state_q;
      reg local_q;
      reg [LineW-1:0] line_q;
      reg [9:0] txnid_q;
      reg [1:0] op_q;
      reg [PW-1:0] targets_q;
      reg [PW-1:0] send_left_q;
      reg [PW-1:0] pending_q;
      reg [PW-1:0] kept_q;
      reg data_q;
      reg dirty_q;
      reg any_dirty_q;
      reg [PW-1:0] fwd_from_q;
      reg [PW-1:0] home_q;
      reg [1:0] fwd_link_q;
      reg [9:0] fwd_txnid_q;
      reg wake_q;
      reg ordered_q;
      reg [2:0] hold_kind_q;
      reg [IdxW-1:0] wait_idx_q;
      reg err_q;

      wire hit_alloc = alloc_valid && (alloc_idx == Me);
      wire hit_retry = retry_valid && (retry_idx == Me);
      wire hit_dec = dec_valid && (dec_idx == Me);
      wire hit_send = send_valid && (send_idx == Me);
      wire hit_ans_rsp = ans_rsp_valid && (ans_rsp_idx == Me);
      wire hit_ans_dat = ans_dat_valid && (ans_dat_idx == Me);
      wire hit_take = take_valid && (take_idx == Me);
      wire hit_upd_load = upd_load_valid && (upd_load_idx == Me);
      wire hit_upd_done = upd_done_valid && (upd_done_idx == Me);
      wire hit_rsp_load = rsp_load_valid && (rsp_load_idx == Me);
      wire hit_fin_load = fin_load_valid && (fin_load_idx == Me);
      wire hit_retire = retire_valid && (retire_idx == Me);
      wire hit_free = (free_rsp_valid && (free_rsp_idx == Me)) ||
          (free_dat_valid && (free_dat_idx == Me)) || (free_done_valid && (free_done_idx == Me));

      // Wake-up of a held entry
      wire released = local_q ? rel_free[wait_idx_q] : rel_idle[wait_idx_q];
      wire wake_event = ((hold_kind_q == HoldBusy) && busy_end_valid && (busy_end_line == line_q)) ||
          ((hold_kind_q == HoldEntry) && released) ||
          ((hold_kind_q == HoldGrant) && grant_free_valid && (grant_free_line == line_q)) ||
          ((hold_kind_q == HoldWb) && wb_done_valid && (wb_done_line == line_q)) ||
          ((hold_kind_q == HoldTake) && take_free) ||
          ((hold_kind_q == HoldWrite) && release_valid && (release_line == line_q)) ||
          ((hold_kind_q == HoldGrant) && down_rise);

      // Drop the sockets that a leaving local snoop cleared from a back-invalidation or remote
      // phase not yet sent. The victim's filter way is already reserved for another line, so a
      // back-invalidation holds the only copy of the victim's presence, and the snoop's filter
      // update may still wait where a remote phase's lookup cannot see it.
      wire unsent = !local_q && ((state_q == StLookup) || (state_q == StHold));
      wire [PW-1:0] retire_drop = (retire_valid && unsent && (retire_line == line_q)) ?
          retire_clear : {PW{1'b0}};
      wire [PW-1:0] targets_next = ((hit_dec && dec_set_targets) ? dec_targets : targets_q) &
          ~retire_drop;

      // Gathering ends when every snoop is out and answered, already in the cycle of the last
      // answer, so a finished back-invalidation releases its held snoops a cycle sooner
      wire [PW-1:0] answered_bits = (hit_ans_rsp ? ans_rsp_bit : {PW{1'b0}}) |
          (hit_ans_dat ? ans_dat_bit : {PW{1'b0}});
      wire [PW-1:0] pending_left = pending_q & ~answered_bits;
      wire gathered = (state_q == StOut) && ((send_left_q & ~down_q) == {PW{1'b0}}) &&
          ((pending_left & ~down_q) == {PW{1'b0}});

      // A forwarder lost after its snoop went out and before its answer counts as having
      // forwarded, because the line may already be at the requester. Its data counts as dirty,
      // so a forwarding SnpUnique grants M. Dirty data from another socket means that the
      // forwarder held no copy, so that data goes to the requester instead.
      wire dirty_in = dirty_q || (hit_ans_dat && ans_dat_write && ans_dat_dirty);
      wire fwd_kind = !local_q && ((op_q == KindSharedFwd) || (op_q == KindUniqueFwd));
      wire [PW-1:0] fwd_bit = fwd_kind ? (targets_q & ~(targets_q - {{(PW - 1) {1'b0}}, 1'b1})) :
          {PW{1'b0}};
      wire [PW-1:0] fwd_lost = (gathered && !dirty_in) ?
          (fwd_bit & pending_left & ~send_left_q & down_q) : {PW{1'b0}};
      wire [PW-1:0] fwd_answered = (hit_ans_rsp && ans_rsp_fwd) ? ans_rsp_bit : {PW{1'b0}};

      // A local snoop still waiting for a lost socket is answered with err
      wire lost_wait = local_q && (state_q == StOut) &&
          (((send_left_q | pending_q) & down_q) != {PW{1'b0}});

      // Control state
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          state_q     <= StFree;
          local_q     <= 1'b0;
          targets_q   <= {PW{1'b0}};
          send_left_q <= {PW{1'b0}};
          pending_q   <= {PW{1'b0}};
          kept_q      <= {PW{1'b0}};
          data_q      <= 1'b0;
          dirty_q     <= 1'b0;
          any_dirty_q <= 1'b0;
          fwd_from_q  <= {PW{1'b0}};
          home_q      <= {PW{1'b0}};
          wake_q      <= 1'b0;
          ordered_q   <= 1'b0;
          hold_kind_q <= HoldBusy;
          wait_idx_q  <= {IdxW{1'b0}};
          err_q       <= 1'b0;
        end else begin
          if (hit_alloc) begin
            state_q     <= StLookup;
            local_q     <= alloc_local;
            targets_q   <= alloc_targets & ~alloc_drop;
            send_left_q <= {PW{1'b0}};
            pending_q   <= {PW{1'b0}};
            kept_q      <= {PW{1'b0}};
            data_q      <= 1'b0;
            dirty_q     <= 1'b0;
            any_dirty_q <= 1'b0;
            fwd_from_q  <= {PW{1'b0}};
            home_q      <= {PW{1'b0}};
            wake_q      <= 1'b0;
            ordered_q   <= 1'b0;
            err_q       <= 1'b0;
          end

          if (hit_retry) begin
            state_q <= StLookup;
            wake_q  <= 1'b0;
          end else if ((state_q == StHold) && wake_event) begin
            wake_q <= 1'b1;
          end

          // Record the decision of the lookup
          if (hit_dec) begin
            state_q     <= dec_state;
            hold_kind_q <= dec_hold_kind;
            wait_idx_q  <= dec_wait_idx;
            wake_q      <= dec_wake;
            home_q      <= dec_home;
            ordered_q   <= ordered_q || dec_ordered;
            err_q       <= err_q || dec_err;
            if (dec_state == StOut) begin
              send_left_q <= targets_next;
              pending_q   <= targets_next;
            end
          end
          if (lost_wait) begin
            err_q <= 1'b1;
          end
          if (hit_dec || (retire_drop != {PW{1'b0}})) begin
            targets_q <= targets_next;
          end

          // Snoops out and answers in
          if (hit_send) begin
            send_left_q <= send_left_q & ~send_bit;
          end
          if (hit_ans_rsp || hit_ans_dat) begin
            pending_q <= pending_left;
            kept_q <= kept_q | ((hit_ans_rsp && ans_rsp_kept) ? ans_rsp_bit : {PW{1'b0}}) |
                ((hit_ans_dat && ans_dat_kept) ? ans_dat_bit : {PW{1'b0}});
            any_dirty_q <= any_dirty_q || (hit_ans_rsp && ans_rsp_dirty) ||
                (hit_ans_dat && ans_dat_dirty);
            data_q <= data_q || (hit_ans_dat && ans_dat_write);
            dirty_q <= dirty_q || (hit_ans_dat && ans_dat_write && ans_dat_dirty);
          end
          if (hit_ans_rsp || (fwd_lost != {PW{1'b0}})) begin
            fwd_from_q <= fwd_from_q | fwd_answered | fwd_lost;
          end
          if (fwd_lost != {PW{1'b0}}) begin
            any_dirty_q <= 1'b1;
          end

          if (gathered) begin
            state_q <= local_q ? StUpdate : StDone;
          end

          // Taken WriteBack data is dirty
          if (hit_take) begin
            state_q     <= StUpdate;
            data_q      <= 1'b1;
            dirty_q     <= 1'b1;
            any_dirty_q <= 1'b1;
          end

          // Answer path
          if (hit_upd_load) begin
            state_q <= StUpdBusy;
          end
          if (hit_upd_done) begin
            state_q <= data_q ? StAnsDat : StAnsRsp;
          end
          if (hit_rsp_load || hit_fin_load) begin
            state_q <= StSending;
          end
          // A local snoop leaves through the retire pick, which announces its line
          if (hit_free) begin
            state_q <= local_q ? StRetire : StFree;
          end
          if (hit_retire) begin
            state_q <= StFree;
          end
        end
      end

      // Fields written at allocation, and the kind at a hold
      always @(posedge clk) begin
        if (hit_alloc) begin
          line_q      <= alloc_line;
          txnid_q     <= alloc_txnid;
          op_q        <= alloc_kind;
          fwd_link_q  <= alloc_fwd_link;
          fwd_txnid_q <= alloc_fwd_txnid;
        end
        // A local snoop ahead of a remote phase may have downgraded the owner, so the phase
        // no longer forwards and ends in the home phase
        if (hit_dec && dec_unforward && (op_q == KindUniqueFwd)) begin
          op_q <= KindUnique;
        end
      end

      assign rel_free[e] = (state_q == StFree);
      // Let a back-invalidation pass a local snoop that waits for it in the line-busy hold
      assign rel_idle[e] = (state_q == StFree) || ((state_q == StHold) && !ordered_q);

      assign ent_state[e*4+:4] = state_q;
      assign ent_local[e] = local_q;
      assign ent_line[e*LineW+:LineW] = line_q;
      assign ent_txnid[e*10+:10] = txnid_q;
      assign ent_op[e*2+:2] = op_q;
      assign ent_targets[e*PW+:PW] = targets_q;
      assign ent_send_left[e*PW+:PW] = send_left_q & ~down_q;
      assign ent_pending[e*PW+:PW] = pending_q & ~down_q;
      assign ent_kept[e*PW+:PW] = kept_q;
      assign ent_data[e] = data_q;
      assign ent_dirty[e] = dirty_q;
      assign ent_any_dirty[e] = any_dirty_q;
      assign ent_fwd_from[e*PW+:PW] = fwd_from_q;
      assign ent_home[e*PW+:PW] = home_q;
      assign ent_fwd_link[e*2+:2] = fwd_link_q;
      assign ent_fwd_txnid[e*10+:10] = fwd_txnid_q;
      assign ent_wake[e] = wake_q;
      assign ent_ordered[e] = ordered_q;
      assign ent_err[e] = err_q;
    end
  endgenerate

endmodule
