// Inbound proxy entry state

module mcb_in_proxy_state #(
    parameter integer ENTRIES = 128,
    parameter integer PRESENCE_W = 1
) (
    input  wire                       clk,
    input  wire                       rst_n,
    // Intake and activation
    input  wire                       s0_new,
    input  wire [$clog2(ENTRIES)-1:0] entry_index,
    input  wire                       s0_op_good,
    input  wire                       s1_activate,
    input  wire                       s1_direct,
    input  wire                       s1_read,
    input  wire [$clog2(ENTRIES)-1:0] s1_index,
    input  wire                       retry_load,
    input  wire [$clog2(ENTRIES)-1:0] retry_load_index,
    input  wire [        ENTRIES-1:0] set_wake,
    // Work taken by the output stages
    input  wire                       req_load,
    input  wire [  $clog2(ENTRIES):0] req_load_index,
    input  wire                       req_fire_wd,
    input  wire [  $clog2(ENTRIES):0] req_fire_index,
    input  wire                       req_offer,
    input  wire [$clog2(ENTRIES)-1:0] req_offer_index,
    input  wire                       req_recheck,
    input  wire [$clog2(ENTRIES)-1:0] req_pick_entry,
    input  wire                       offer_clear,
    input  wire                       flt_load,
    input  wire [$clog2(ENTRIES)-1:0] flt_load_index,
    input  wire                       se_load,
    input  wire [$clog2(ENTRIES)-1:0] se_load_index,
    input  wire                       rsp_take,
    input  wire [$clog2(ENTRIES)-1:0] rsp_take_index,
    input  wire                       ack_load,
    input  wire [$clog2(ENTRIES)-1:0] ack_load_index,
    // CompAck and WriteData transferred to the die
    input  wire                       ack_sent_valid,
    input  wire [$clog2(ENTRIES)-1:0] ack_sent_index,
    input  wire                       wd_sent_valid,
    input  wire [$clog2(ENTRIES)-1:0] wd_sent_index,
    input  wire                       wd_take,
    input  wire                       held_take,
    // Filter answers
    input  wire                       flt_rsp_valid,
    input  wire [                7:0] flt_rsp_tag,
    input  wire [                1:0] flt_rsp_status,
    input  wire [     PRESENCE_W-1:0] flt_rsp_presence,
    input  wire [     PRESENCE_W-1:0] flt_rsp_victim_presence,
    // Snoop engine completions and takes
    input  wire                       se_done_valid,
    input  wire [                6:0] se_done_entry,
    input  wire                       se_done_data_valid,
    input  wire                       se_wb_take_valid,
    input  wire [                6:0] se_wb_take_entry,
    // Local home responses
    input  wire                       prx_rsp_in_valid,
    input  wire [                1:0] prx_rsp_in_opcode,
    input  wire [                9:0] prx_rsp_in_txnid,
    input  wire                       prx_dat_in_valid,
    output wire                       prx_dat_in_ready,
    input  wire [                1:0] prx_dat_in_opcode,
    input  wire [                9:0] prx_dat_in_txnid,
    input  wire [                1:0] prx_dat_in_state,
    input  wire                       prx_dat_in_dirty,
    input  wire                       prx_dat_in_err,
    input  wire                       direct_ready,
    input  wire                       held_write_ready,
    input  wire                       grant_free_valid,
    input  wire [               47:0] grant_free_addr,
    input  wire                       grant_retire,
    input  wire                       busy_end_valid,
    input  wire [               47:0] busy_end_addr,
    input  wire                       wb_done_valid,
    input  wire [               47:0] wb_done_addr,
    input  wire                       s1_grant_wait,
    input  wire                       line_read_err,
    input  wire [               41:0] line_read,
    input  wire                       se_local_done_valid,
    input  wire [               47:0] se_local_done_addr,
    input  wire                       alloc_issue,
    input  wire [$clog2(ENTRIES)-1:0] alloc_issue_index,
    input  wire                       first_answer,
    input  wire                       veto_retry,
    input  wire [                7:0] flt_req_tag,
    output wire                       flt_req_mark,
    output wire                       flt_req_unmark,
    // Remote phase (4S)
    input  wire                       remote_start,
    input  wire                       remote_home_alloc,
    input  wire                       remote_present,
    input  wire                       remote_home_done,
    input  wire                       remote_grant,
    input  wire                       remote_comp,
    // Entry fields
    input  wire [     ENTRIES*42-1:0] ent_line,
    input  wire [      ENTRIES*2-1:0] ent_link,
    input  wire [      ENTRIES*3-1:0] ent_op,
    input  wire [      ENTRIES*2-1:0] ent_fop,
    // Entry state
    output reg  [        ENTRIES-1:0] ent_valid_q,
    output reg  [        ENTRIES-1:0] ent_active_q,
    output reg  [        ENTRIES-1:0] ent_taken_q,
    output reg  [        ENTRIES-1:0] ent_backinv_q,
    output reg  [        ENTRIES-1:0] ent_victim_wb_q,
    output reg  [        ENTRIES-1:0] ent_decided_q,
    output reg  [        ENTRIES-1:0] ent_alloc_done_q,
    output reg  [        ENTRIES-1:0] ent_granted_q,
    output reg  [        ENTRIES-1:0] ent_reserved_q,
    output reg  [        ENTRIES-1:0] ent_released_q,
    output reg  [        ENTRIES-1:0] ent_err_q,
    output reg  [        ENTRIES-1:0] ent_presented_q,
    output reg  [        ENTRIES-1:0] ent_checked_q,
    output reg  [        ENTRIES-1:0] ent_takeable,
    output reg  [        ENTRIES-1:0] ent_read,
    output reg  [        ENTRIES-1:0] ent_wb,
    output wire [        ENTRIES-1:0] retry_request,
    // Work waiting for a shared output
    output reg  [      2*ENTRIES-1:0] req_flag_q,
    output reg  [        ENTRIES-1:0] flt_flag_q,
    output reg  [        ENTRIES-1:0] se_flag_q,
    output reg  [        ENTRIES-1:0] rsp_flag_q,
    output reg  [        ENTRIES-1:0] ack_flag_q,
    // Decoded answers
    output wire [$clog2(ENTRIES)-1:0] flt_entry,
    output wire                       flt_answer,
    output wire                       victim_new_valid,
    output wire                       victim_backinv_valid,
    output wire [$clog2(ENTRIES)-1:0] done_entry,
    output wire                       done_expected,
    output wire                       victim_write,
    output wire [$clog2(ENTRIES)-1:0] home_rsp_entry,
    output wire                       home_rsp_own_ok,
    output wire                       home_rsp_victim_ok,
    output wire [$clog2(ENTRIES)-1:0] home_dat_entry,
    output wire                       home_dat_ok,
    output wire                       home_dat_direct,
    output wire                       home_dat_held,
    output wire                       home_dat_take,
    output wire                       home_dat_dirty_shared,
    output wire [                1:0] home_dat_state,
    output wire [$clog2(ENTRIES)-1:0] take_entry,
    output wire                       take_ok,
    // Picks
    output wire                       decide_valid,
    output wire [$clog2(ENTRIES)-1:0] decide_index,
    output wire                       mark_valid,
    output wire [$clog2(ENTRIES)-1:0] mark_index,
    output wire                       held_valid,
    output wire [$clog2(ENTRIES)-1:0] held_index,
    output wire                       free_valid,
    output wire [$clog2(ENTRIES)-1:0] free_index,
    output wire                       free_advance,
    output wire                       wd_valid,
    output wire [  $clog2(ENTRIES):0] wd_index
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mcb_defs.vh"
  `include "mcb_flit.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer IndexW = $clog2(ENTRIES);
  localparam integer LineW = MCB_LINE_ADDR_W;
  localparam integer UseU = (PRESENCE_W > 1) ? 1 : 0;

  localparam [1:0] FltAlloc = 2'd0;
  localparam [1:0] FltUpdate = 2'd1;
  localparam [1:0] FltRelease = 2'd2;
  localparam [1:0] FltHit = 2'd0;
  localparam [1:0] FltVictim = 2'd2;
  localparam [1:0] FltRetry = 2'd3;

  // Entry state held here only
  reg     [  ENTRIES-1:0] ent_bad_q;
  reg     [  ENTRIES-1:0] ent_retry_q;
  reg     [  ENTRIES-1:0] ent_alloc_wait_q;
  reg     [  ENTRIES-1:0] ent_victim_sent_q;
  reg     [  ENTRIES-1:0] ent_ack_sent_q;
  reg     [  ENTRIES-1:0] ent_data_sent_q;
  reg     [  ENTRIES-1:0] ent_flt_out_q;
  reg     [  ENTRIES-1:0] ent_rsp_sent_q;
  reg     [  ENTRIES-1:0] ent_wd_out_q;
  reg     [  ENTRIES-1:0] ent_freeing_q;
  reg     [  ENTRIES-1:0] ent_deciding_q;
  reg     [2*ENTRIES-1:0] wd_flag_q;
  reg     [  ENTRIES-1:0] mark_flag_q;
  reg     [  ENTRIES-1:0] held_flag_q;
  reg     [  ENTRIES-1:0] ent_waiting;
  reg     [  ENTRIES-1:0] ent_evict;
  reg     [  ENTRIES-1:0] ent_finished;
  reg     [  ENTRIES-1:0] ent_decide;

  // Wake and pick-clear vectors
  reg     [  ENTRIES-1:0] retry_clear;
  reg     [  ENTRIES-1:0] retry_wake;
  reg     [  ENTRIES-1:0] flt_clear;
  reg     [  ENTRIES-1:0] alloc_wake;

  // Pick loads
  wire                    wd_load;
  wire    [     IndexW:0] wd_load_index;
  wire                    held_load;
  wire    [   IndexW-1:0] held_load_index;
  wire                    decide_load;
  wire    [   IndexW-1:0] decide_load_index;
  wire                    free_load;
  wire    [   IndexW-1:0] free_load_index;
  wire                    mark_load;
  wire    [   IndexW-1:0] mark_load_index;

  wire                    home_dat_release;
  wire                    decide_release;
  wire                    release_answer;
  wire    [          2:0] home_dat_op;
  wire                    free_done;
  wire                    update_quiet;
  wire                    update_sender;

  // Wakes
  reg                     wake_valid_q;
  reg     [    LineW-1:0] wake_line_q;
  wire                    event_valid;
  wire    [    LineW-1:0] event_line;
  reg     [  ENTRIES-1:0] ent_grant_wait_q;
  reg     [  ENTRIES-1:0] alloc_late_q;

  integer                 i;

  // Entry classes
  always @(*) begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      ent_read[i] = (ent_op[3*i+:3] == MCB_LOP_READ_SHARED[2:0]) ||
          (ent_op[3*i+:3] == MCB_LOP_READ_UNIQUE[2:0]) ||
          (ent_op[3*i+:3] == MCB_LOP_CLEAN_UNIQUE[2:0]);
      ent_wb[i] = (ent_op[3*i+:3] == MCB_LOP_WRITE_BACK[2:0]);
      ent_evict[i] = (ent_op[3*i+:3] == MCB_LOP_EVICT[2:0]);
      ent_waiting[i] = ent_valid_q[i] && !ent_active_q[i] && !ent_taken_q[i] && !ent_bad_q[i];
      ent_finished[i] = ent_valid_q[i] && !ent_freeing_q[i] && !ent_wd_out_q[i] && (ent_bad_q[i] ||
          (ent_read[i] && ent_decided_q[i] && ent_ack_sent_q[i] && ent_data_sent_q[i] &&
          ent_released_q[i] && !ent_victim_wb_q[i] && !ent_backinv_q[i]) ||
          ((ent_wb[i] || ent_evict[i]) && ent_rsp_sent_q[i] && !ent_flt_out_q[i] &&
          ent_released_q[i]));
      ent_takeable[i] = ent_valid_q[i] && ent_wb[i] && !ent_bad_q[i] && !ent_taken_q[i] &&
          !ent_presented_q[i] && !rsp_flag_q[i] && !ent_rsp_sent_q[i];
      ent_decide[i] = ent_valid_q[i] && ent_granted_q[i] && ent_alloc_done_q[i] &&
          !ent_decided_q[i] && !ent_deciding_q[i];
    end
  end

  assign retry_request = ent_retry_q & ent_waiting;

  // Frees and victim ends come one a cycle, because a local-home Comp and an entry free each
  // wait a cycle when they would meet an earlier one. A WriteBack free is announced twice with
  // one line. Retired grants have their own comparator, as each read ends with one.
  assign event_valid = wake_valid_q || busy_end_valid || wb_done_valid;
  assign event_line = ({LineW{wake_valid_q}} & wake_line_q) |
      ({LineW{busy_end_valid}} & busy_end_addr[47:6]) |
      ({LineW{wb_done_valid}} & wb_done_addr[47:6]);

  // Wake vectors
  always @(*) begin
    retry_clear = {ENTRIES{1'b0}};
    flt_clear   = {ENTRIES{1'b0}};
    if (retry_load) begin
      retry_clear[retry_load_index] = 1'b1;
    end
    if (flt_load) begin
      flt_clear[flt_load_index] = 1'b1;
    end
    for (i = 0; i < ENTRIES; i = i + 1) begin
      retry_wake[i] = ent_waiting[i] && (set_wake[i] || (ent_grant_wait_q[i] && grant_free_valid) ||
          (event_valid && (ent_line[LineW*i+:LineW] == event_line)) ||
          (grant_free_valid && (ent_line[LineW*i+:LineW] == grant_free_addr[47:6])) ||
          (se_local_done_valid && (ent_line[LineW*i+:LineW] == se_local_done_addr[47:6])));
      alloc_wake[i] = ent_alloc_wait_q[i] && (release_answer || mark_valid || first_answer);
    end
  end

  // Decode the filter answer, the snoop completion and the home responses
  assign flt_entry = flt_rsp_tag[IndexW-1:0];
  assign flt_answer = flt_rsp_valid && !flt_rsp_tag[7] && ent_valid_q[flt_entry];
  assign release_answer = flt_answer && ((ent_fop[2*flt_entry+:2] == FltRelease) ||
      (ent_wb[flt_entry] && ent_presented_q[flt_entry]));
  assign victim_new_valid = flt_answer && (ent_fop[2*flt_entry+:2] == FltAlloc) &&
      (flt_rsp_status == FltVictim);
  assign victim_backinv_valid = victim_new_valid &&
      (flt_rsp_victim_presence != {PRESENCE_W{1'b0}});

  assign done_entry = se_done_entry[IndexW-1:0];
  assign done_expected = se_done_valid && ent_backinv_q[done_entry];
  assign victim_write = done_expected && se_done_data_valid;

  assign home_rsp_entry = prx_rsp_in_txnid[IndexW-1:0];
  assign home_rsp_own_ok = (prx_rsp_in_opcode == MCB_DRSP_COMP) && (prx_rsp_in_txnid == entry_txnid(
      1'b0, home_rsp_entry
  )) && ent_valid_q[home_rsp_entry] && ent_wb[home_rsp_entry] && ent_presented_q[home_rsp_entry] &&
      !rsp_flag_q[home_rsp_entry] && !ent_rsp_sent_q[home_rsp_entry];
  assign home_rsp_victim_ok = (prx_rsp_in_opcode == MCB_DRSP_COMP) &&
      (prx_rsp_in_txnid == entry_txnid(
      1'b1, home_rsp_entry
  )) && ent_victim_wb_q[home_rsp_entry] && ent_victim_sent_q[home_rsp_entry];

  assign home_dat_entry = prx_dat_in_txnid[IndexW-1:0];
  assign home_dat_op = ent_op[3*home_dat_entry+:3];
  assign home_dat_ok = (prx_dat_in_opcode == MCB_DDAT_COMP_DATA) &&
      (prx_dat_in_txnid == entry_txnid(
      1'b0, home_dat_entry
  )) && ent_valid_q[home_dat_entry] && ent_active_q[home_dat_entry] && ent_read[home_dat_entry] &&
      !ent_granted_q[home_dat_entry];
  assign home_dat_direct = home_dat_ok && ent_alloc_done_q[home_dat_entry] && direct_ready;
  assign home_dat_held = home_dat_ok && !home_dat_direct && held_write_ready;
  assign prx_dat_in_ready = !home_dat_ok || home_dat_direct || held_write_ready;
  assign home_dat_take = prx_dat_in_valid && prx_dat_in_ready;
  assign home_dat_dirty_shared = (home_dat_op == MCB_LOP_READ_SHARED[2:0]) &&
      (prx_dat_in_dirty || (prx_dat_in_state == MCB_STATE_M));
  assign home_dat_state = (home_dat_op == MCB_LOP_READ_SHARED[2:0]) ? MCB_STATE_S :
      prx_dat_in_state;

  // End a read with RELEASE only when the set word changes: a reserved victim way, or U in 4S.
  // Every other read clears its busy mark through the free port and costs one filter operation.
  assign home_dat_release = (UseU != 0) || ent_reserved_q[home_dat_entry];
  assign decide_release = (UseU != 0) || ent_reserved_q[decide_index];

  // A presented WriteBack's UPDATE answer is its presence clear, and a taken one needs none
  assign update_quiet = ent_wb[flt_entry] && (ent_presented_q[flt_entry] ||
      ent_taken_q[flt_entry] || (take_ok && (take_entry == flt_entry)));
  assign update_sender = ent_wb[flt_entry] && !update_quiet && (flt_rsp_status == FltHit) &&
      ((flt_rsp_presence & link_bit(ent_link[2*flt_entry+:2])) != {PRESENCE_W{1'b0}});

  // A WriteBack's sender check marks its way until the presence clear, which ends the mark
  assign flt_req_mark = !flt_req_tag[7] && ent_wb[flt_req_tag[IndexW-1:0]] &&
      !ent_presented_q[flt_req_tag[IndexW-1:0]];
  assign flt_req_unmark = !flt_req_tag[7] && ent_wb[flt_req_tag[IndexW-1:0]] &&
      ent_presented_q[flt_req_tag[IndexW-1:0]];

  assign take_entry = se_wb_take_entry[IndexW-1:0];
  assign take_ok = se_wb_take_valid && ent_takeable[take_entry];

  // Note busy marks freed while an ALLOC is in the filter. The filter compared the marks at
  // issue, so an ALLOC answered RETRY after such a free retries at once instead of waiting.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_late_q <= {ENTRIES{1'b0}};
    end else begin
      alloc_late_q <= alloc_late_q | {ENTRIES{mark_valid || first_answer}};
      if (alloc_issue) begin
        alloc_late_q[alloc_issue_index] <= 1'b0;
      end
    end
  end

  assign free_done = free_valid && free_advance;

  // Entry state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_valid_q       <= {ENTRIES{1'b0}};
      ent_bad_q         <= {ENTRIES{1'b0}};
      ent_active_q      <= {ENTRIES{1'b0}};
      ent_retry_q       <= {ENTRIES{1'b0}};
      ent_taken_q       <= {ENTRIES{1'b0}};
      ent_alloc_done_q  <= {ENTRIES{1'b0}};
      ent_alloc_wait_q  <= {ENTRIES{1'b0}};
      ent_backinv_q     <= {ENTRIES{1'b0}};
      ent_victim_wb_q   <= {ENTRIES{1'b0}};
      ent_victim_sent_q <= {ENTRIES{1'b0}};
      ent_granted_q     <= {ENTRIES{1'b0}};
      ent_decided_q     <= {ENTRIES{1'b0}};
      ent_ack_sent_q    <= {ENTRIES{1'b0}};
      ent_data_sent_q   <= {ENTRIES{1'b0}};
      ent_released_q    <= {ENTRIES{1'b0}};
      ent_reserved_q    <= {ENTRIES{1'b0}};
      ent_presented_q   <= {ENTRIES{1'b0}};
      ent_checked_q     <= {ENTRIES{1'b0}};
      ent_flt_out_q     <= {ENTRIES{1'b0}};
      ent_rsp_sent_q    <= {ENTRIES{1'b0}};
      ent_wd_out_q      <= {ENTRIES{1'b0}};
      ent_freeing_q     <= {ENTRIES{1'b0}};
      ent_err_q         <= {ENTRIES{1'b0}};
      req_flag_q        <= {2 * ENTRIES{1'b0}};
      wd_flag_q         <= {2 * ENTRIES{1'b0}};
      flt_flag_q        <= {ENTRIES{1'b0}};
      mark_flag_q       <= {ENTRIES{1'b0}};
      se_flag_q         <= {ENTRIES{1'b0}};
      rsp_flag_q        <= {ENTRIES{1'b0}};
      ack_flag_q        <= {ENTRIES{1'b0}};
      held_flag_q       <= {ENTRIES{1'b0}};
      ent_deciding_q    <= {ENTRIES{1'b0}};
    end else begin
      // Clear what the picks take
      if (req_load) begin
        req_flag_q[req_load_index] <= 1'b0;
      end
      if (wd_load) begin
        wd_flag_q[wd_load_index] <= 1'b0;
      end
      if (se_load) begin
        se_flag_q[se_load_index] <= 1'b0;
      end
      if (rsp_take) begin
        rsp_flag_q[rsp_take_index] <= 1'b0;
      end
      if (ack_load) begin
        ack_flag_q[ack_load_index] <= 1'b0;
      end
      if (held_load) begin
        held_flag_q[held_load_index] <= 1'b0;
      end
      if (decide_load) begin
        ent_deciding_q[decide_load_index] <= 1'b1;
      end
      if (free_load) begin
        ent_freeing_q[free_load_index] <= 1'b1;
      end
      if (mark_load) begin
        mark_flag_q[mark_load_index] <= 1'b0;
      end

      // Wake waiting entries and filter retries
      ent_retry_q <= (ent_retry_q & ~retry_clear) | retry_wake;
      if (s1_grant_wait && (grant_free_valid || grant_retire)) begin
        ent_retry_q[s1_index] <= 1'b1;
      end
      ent_alloc_wait_q <= ent_alloc_wait_q & ~alloc_wake;
      flt_flag_q <= (flt_flag_q & ~flt_clear) | alloc_wake;

      // New entry
      if (s0_new) begin
        ent_valid_q[entry_index]       <= 1'b1;
        ent_bad_q[entry_index]         <= !s0_op_good;
        ent_active_q[entry_index]      <= 1'b0;
        ent_retry_q[entry_index]       <= 1'b0;
        ent_taken_q[entry_index]       <= 1'b0;
        ent_alloc_done_q[entry_index]  <= 1'b0;
        ent_alloc_wait_q[entry_index]  <= 1'b0;
        ent_backinv_q[entry_index]     <= 1'b0;
        ent_victim_wb_q[entry_index]   <= 1'b0;
        ent_victim_sent_q[entry_index] <= 1'b0;
        ent_granted_q[entry_index]     <= 1'b0;
        ent_decided_q[entry_index]     <= 1'b0;
        ent_ack_sent_q[entry_index]    <= 1'b0;
        ent_data_sent_q[entry_index]   <= 1'b0;
        ent_released_q[entry_index]    <= 1'b0;
        ent_reserved_q[entry_index]    <= 1'b0;
        ent_presented_q[entry_index]   <= 1'b0;
        ent_checked_q[entry_index]     <= 1'b0;
        ent_flt_out_q[entry_index]     <= 1'b0;
        ent_rsp_sent_q[entry_index]    <= 1'b0;
        ent_err_q[entry_index]         <= 1'b0;
        ent_deciding_q[entry_index]    <= 1'b0;
      end

      // Activation, with the read presented at once when the output is free
      if (s1_activate) begin
        ent_active_q[s1_index]  <= 1'b1;
        flt_flag_q[s1_index]    <= 1'b1;
        ent_flt_out_q[s1_index] <= 1'b1;
        if (!s1_direct && s1_read && (UseU == 0)) begin
          req_flag_q[{1'b0, s1_index}] <= 1'b1;
        end
      end

      // Request offered to the local home
      if (req_load && req_load_index[IndexW]) begin
        ent_victim_sent_q[req_load_index[IndexW-1:0]] <= 1'b1;
      end
      if (req_offer) begin
        ent_presented_q[req_offer_index] <= 1'b1;
      end

      // Look a WriteBack's sender up again after a victim was chosen, and send its presence
      // clear when it is presented
      if (victim_backinv_valid) begin
        ent_checked_q <= {ENTRIES{1'b0}};
      end
      // Send no second lookup for a WriteBack taken in this cycle. The take has freed its mark,
      // since no lookup was out, and the lookup's answer would free it again.
      if (req_recheck && !(take_ok && (take_entry == req_pick_entry))) begin
        flt_flag_q[req_pick_entry]    <= 1'b1;
        ent_flt_out_q[req_pick_entry] <= 1'b1;
      end
      if (offer_clear) begin
        ent_flt_out_q[req_pick_entry] <= 1'b1;
      end
      if (req_fire_wd) begin
        wd_flag_q[req_fire_index] <= 1'b1;
      end

      // Hold the entry until its WriteData has left on die_dat_out, because the home may send
      // the WriteBack's Comp before it takes the data
      if (wd_sent_valid) begin
        ent_wd_out_q[wd_sent_index] <= 1'b0;
      end
      if (req_fire_wd) begin
        ent_wd_out_q[req_fire_index[IndexW-1:0]] <= 1'b1;
      end

      // Filter answers
      if (flt_answer) begin
        ent_flt_out_q[flt_entry] <= 1'b0;
        case (ent_fop[2*flt_entry+:2])
          FltAlloc: begin
            if (flt_rsp_status == FltVictim) begin
              ent_reserved_q[flt_entry] <= 1'b1;
            end
            if ((flt_rsp_status == FltRetry) &&
                (alloc_late_q[flt_entry] || mark_valid || first_answer || veto_retry)) begin
              flt_flag_q[flt_entry] <= 1'b1;
            end else if (flt_rsp_status == FltRetry) begin
              ent_alloc_wait_q[flt_entry] <= 1'b1;
            end else if ((flt_rsp_status == FltVictim) &&
                         (flt_rsp_victim_presence != {PRESENCE_W{1'b0}})) begin
              ent_backinv_q[flt_entry] <= 1'b1;
              se_flag_q[flt_entry] <= 1'b1;
            end else begin
              ent_alloc_done_q[flt_entry] <= 1'b1;
            end
          end
          FltUpdate: begin
            if (update_sender) begin
              req_flag_q[{1'b0, flt_entry}] <= 1'b1;
              ent_checked_q[flt_entry] <= 1'b1;
            end else if (!update_quiet) begin
              rsp_flag_q[flt_entry] <= 1'b1;
            end

            // Free a stale or taken WriteBack's mark, as no presence clear will end it
            if (ent_wb[flt_entry] && !update_sender && !ent_presented_q[flt_entry]) begin
              mark_flag_q[flt_entry] <= 1'b1;
            end
            if (ent_evict[flt_entry] || ent_presented_q[flt_entry]) begin
              ent_released_q[flt_entry] <= 1'b1;
            end
          end
          default: begin
            ent_released_q[flt_entry] <= 1'b1;
          end
        endcase
      end

      // Back-invalidation done, with a dirty victim written back through CA-B
      if (done_expected) begin
        ent_backinv_q[done_entry] <= 1'b0;
        ent_alloc_done_q[done_entry] <= 1'b1;
        if (se_done_data_valid) begin
          ent_victim_wb_q[done_entry] <= 1'b1;
          req_flag_q[{1'b1, done_entry}] <= 1'b1;
        end
      end

      // Home CompData
      if (home_dat_take && home_dat_ok) begin
        ent_granted_q[home_dat_entry] <= 1'b1;
        ent_err_q[home_dat_entry] <= prx_dat_in_err;
        if (home_dat_direct) begin
          ent_decided_q[home_dat_entry] <= 1'b1;
          ent_data_sent_q[home_dat_entry] <= 1'b1;
          ack_flag_q[home_dat_entry] <= 1'b1;
          if (home_dat_release) begin
            flt_flag_q[home_dat_entry] <= 1'b1;
          end else begin
            mark_flag_q[home_dat_entry] <= 1'b1;
          end
        end
      end

      // Deferred grant decision
      if (decide_valid) begin
        ent_decided_q[decide_index] <= 1'b1;
        ent_deciding_q[decide_index] <= 1'b0;
        ack_flag_q[decide_index] <= 1'b1;
        held_flag_q[decide_index] <= 1'b1;
        if (decide_release) begin
          flt_flag_q[decide_index] <= 1'b1;
        end else begin
          mark_flag_q[decide_index] <= 1'b1;
        end
      end
      if (held_take) begin
        ent_data_sent_q[held_index] <= 1'b1;
      end
      // Hold the entry, its ID and its dbid until the CompAck has left on die_rsp_out
      if (ack_sent_valid) begin
        ent_ack_sent_q[ack_sent_index] <= 1'b1;
      end
      if (mark_valid) begin
        ent_released_q[mark_index] <= 1'b1;
      end

      // Home Comp for a WriteBack
      if (prx_rsp_in_valid && home_rsp_own_ok) begin
        rsp_flag_q[home_rsp_entry] <= 1'b1;
      end
      if (prx_rsp_in_valid && home_rsp_victim_ok) begin
        ent_victim_wb_q[home_rsp_entry] <= 1'b0;
      end

      // WriteBack taken by a local snoop, waiting or not yet presented
      if (take_ok) begin
        if (!ent_flt_out_q[take_entry]) begin
          mark_flag_q[take_entry] <= 1'b1;
        end
        ent_taken_q[take_entry] <= 1'b1;
        ent_retry_q[take_entry] <= 1'b0;
        rsp_flag_q[take_entry]  <= 1'b1;
        req_flag_q[{1'b0, take_entry}] <= 1'b0;
      end

      // Comp to the requester
      if (rsp_take) begin
        ent_rsp_sent_q[rsp_take_index] <= 1'b1;
      end

      // Remote phase (4S): snoops after the decision, then a home phase or a grant without one
      if (UseU != 0) begin
        if (remote_start) begin
          se_flag_q[flt_entry] <= 1'b1;
        end
        if (remote_home_alloc && !remote_present) begin
          req_flag_q[{1'b0, flt_entry}] <= 1'b1;
        end
        if (remote_home_done) begin
          req_flag_q[{1'b0, done_entry}] <= 1'b1;
        end
        if (remote_grant) begin
          ent_granted_q[done_entry]  <= 1'b1;
          ent_decided_q[done_entry]  <= 1'b1;
          ent_ack_sent_q[done_entry] <= 1'b1;
          flt_flag_q[done_entry]     <= 1'b1;
          if (remote_comp) begin
            rsp_flag_q[done_entry] <= 1'b1;
          end else begin
            held_flag_q[done_entry] <= 1'b1;
          end
        end
        if (rsp_take && ent_read[rsp_take_index]) begin
          ent_data_sent_q[rsp_take_index] <= 1'b1;
        end
      end

      // Free
      if (free_done) begin
        ent_valid_q[free_index]   <= 1'b0;
        ent_active_q[free_index]  <= 1'b0;
        ent_freeing_q[free_index] <= 1'b0;
        ent_retry_q[free_index]   <= 1'b0;
      end
    end
  end

  // Announce a freed line
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wake_valid_q <= 1'b0;
      wake_line_q  <= {LineW{1'b0}};
    end else begin
      wake_valid_q <= free_done;
      if (free_done) begin
        wake_line_q <= line_read;
      end
    end
  end

  // Note entries that wait for a free grant entry, which any retiring grant ends. A grant that
  // retires during the activation attempt wakes the entry at once.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_grant_wait_q <= {ENTRIES{1'b0}};
    end else begin
      if (retry_load) begin
        ent_grant_wait_q[retry_load_index] <= 1'b0;
      end
      if (s1_grant_wait) begin
        ent_grant_wait_q[s1_index] <= 1'b1;
      end
    end
  end

  // WriteData reads
  mcb_rr_pick #(
      .N(2 * ENTRIES)
  ) u_wd_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .request   (wd_flag_q),
      .take      (wd_take),
      .load      (wd_load),
      .load_index(wd_load_index),
      .pick_valid(wd_valid),
      .pick_index(wd_index)
  );

  // Deferred grant decisions, each taken the cycle after it loads
  mcb_rr_pick #(
      .N(ENTRIES)
  ) u_decide_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .request   (ent_decide),
      .take      (decide_valid),
      .load      (decide_load),
      .load_index(decide_load_index),
      .pick_valid(decide_valid),
      .pick_index(decide_index)
  );

  // Busy-mark frees, one per cycle, sent after the grant is decided
  mcb_rr_pick #(
      .N(ENTRIES)
  ) u_mark_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .request   (mark_flag_q),
      .take      (mark_valid),
      .load      (mark_load),
      .load_index(mark_load_index),
      .pick_valid(mark_valid),
      .pick_index(mark_index)
  );

  // Held CompData reads
  mcb_rr_pick #(
      .N(ENTRIES)
  ) u_held_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .request   (held_flag_q),
      .take      (held_take),
      .load      (held_load),
      .load_index(held_load_index),
      .pick_valid(held_valid),
      .pick_index(held_index)
  );

  // Free finished entries one per cycle, returning the REQ credit
  mcb_rr_pick #(
      .N(ENTRIES)
  ) u_free_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .request   (ent_finished),
      .take      (free_done),
      .load      (free_load),
      .load_index(free_load_index),
      .pick_valid(free_valid),
      .pick_index(free_index)
  );

  // Free a cycle later than a back-invalidation end or a victim Comp, and when an error report
  // reads the line port
  assign free_advance = !done_expected && !(prx_rsp_in_valid && home_rsp_victim_ok) &&
      !line_read_err;

  // Inputs only part of which this module reads
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = &{1'b0, flt_rsp_tag, se_done_entry, se_wb_take_entry, se_local_done_addr[5:0], grant_free_addr[5:0],
      busy_end_addr[5:0], wb_done_addr[5:0], flt_req_tag};
  /* verilator lint_on UNUSEDSIGNAL */

  // Shared proxy functions
  `include "mcb_in_proxy_func.vh"

endmodule
