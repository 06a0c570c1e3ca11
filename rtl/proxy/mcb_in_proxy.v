// Inbound proxy

module mcb_in_proxy #(
    parameter integer NUM_LINKS = 1,
    parameter integer PRESENCE_W = NUM_LINKS,
    parameter integer ENTRIES = 128,
    parameter integer GRANT_ENTRIES = 128
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire [           1:0] cfg_socket_id,
    input  wire [ NUM_LINKS-1:0] link_down,
    // Remote requests and CompAcks from the links
    input  wire                  lrx_req_valid,
    output wire                  lrx_req_ready,
    input  wire [         127:0] lrx_req_hdr,
    input  wire [         511:0] lrx_req_data,
    input  wire [           1:0] lrx_req_link,
    input  wire                  lrx_ack_valid,
    output wire                  lrx_ack_ready,
    input  wire [         127:0] lrx_ack_hdr,
    input  wire [           1:0] lrx_ack_link,
    // Comp and CompData to the links
    output wire                  ltx_rsp_valid,
    input  wire                  ltx_rsp_ready,
    output wire [         127:0] ltx_rsp_hdr,
    output wire [           1:0] ltx_rsp_link,
    output wire                  ltx_dat_valid,
    input  wire                  ltx_dat_ready,
    output wire [         127:0] ltx_dat_hdr,
    output wire [         511:0] ltx_dat_data,
    output wire [           1:0] ltx_dat_link,
    output reg  [ NUM_LINKS-1:0] req_credit_free,
    // CA-B towards the local home
    output wire                  prx_req_out_valid,
    input  wire                  prx_req_out_ready,
    output wire [           2:0] prx_req_out_opcode,
    output wire [          47:0] prx_req_out_addr,
    output wire [           9:0] prx_req_out_txnid,
    output wire                  prx_rsp_out_valid,
    input  wire                  prx_rsp_out_ready,
    output wire [           1:0] prx_rsp_out_opcode,
    output wire [           9:0] prx_rsp_out_txnid,
    output wire [           9:0] prx_rsp_out_dbid,
    output wire [           1:0] prx_rsp_out_state,
    output wire                  prx_rsp_out_err,
    output wire                  prx_dat_out_valid,
    input  wire                  prx_dat_out_ready,
    output wire [           1:0] prx_dat_out_opcode,
    output wire [           9:0] prx_dat_out_txnid,
    output wire [           9:0] prx_dat_out_dbid,
    output wire [           1:0] prx_dat_out_state,
    output wire                  prx_dat_out_dirty,
    output wire                  prx_dat_out_err,
    output wire [         511:0] prx_dat_out_data,
    input  wire                  prx_rsp_in_valid,
    output wire                  prx_rsp_in_ready,
    input  wire [           1:0] prx_rsp_in_opcode,
    input  wire [           9:0] prx_rsp_in_txnid,
    input  wire [           9:0] prx_rsp_in_dbid,
    input  wire [           1:0] prx_rsp_in_state,
    input  wire                  prx_rsp_in_err,
    input  wire                  prx_dat_in_valid,
    output wire                  prx_dat_in_ready,
    input  wire [           1:0] prx_dat_in_opcode,
    input  wire [           9:0] prx_dat_in_txnid,
    input  wire [           9:0] prx_dat_in_dbid,
    input  wire [           1:0] prx_dat_in_state,
    input  wire                  prx_dat_in_dirty,
    input  wire                  prx_dat_in_err,
    input  wire [         511:0] prx_dat_in_data,
    // Filter
    output wire                  flt_req_valid,
    input  wire                  flt_req_ready,
    output wire [           1:0] flt_req_op,
    output wire [          47:0] flt_req_addr,
    output wire [           7:0] flt_req_tag,
    output wire [PRESENCE_W-1:0] flt_req_set_mask,
    output wire [PRESENCE_W-1:0] flt_req_clear_mask,
    output wire                  flt_req_u_write,
    output wire                  flt_req_u_value,
    output wire                  flt_free_valid,
    output wire [           7:0] flt_free_tag,
    input  wire                  flt_rsp_valid,
    input  wire [           7:0] flt_rsp_tag,
    input  wire [           1:0] flt_rsp_status,
    input  wire [PRESENCE_W-1:0] flt_rsp_presence,
    input  wire                  flt_rsp_u,
    input  wire [          47:0] flt_rsp_victim_addr,
    input  wire [PRESENCE_W-1:0] flt_rsp_victim_presence,
    input  wire                  flt_rsp_victim_u,
    // Snoop engine requests and completions
    output wire                  se_req_valid,
    input  wire                  se_req_ready,
    output wire [           1:0] se_req_kind,
    output wire [          47:0] se_req_addr,
    output wire [PRESENCE_W-1:0] se_req_targets,
    output wire [           1:0] se_req_fwd_link,
    output wire [           9:0] se_req_fwd_txnid,
    output wire [           6:0] se_req_entry,
    input  wire                  se_done_valid,
    input  wire [           6:0] se_done_entry,
    input  wire                  se_done_fwd_sent,
    input  wire                  se_done_dirty,
    input  wire                  se_done_data_valid,
    input  wire [         511:0] se_done_data,
    // Snoop engine lookup
    input  wire                  se_cam_valid,
    input  wire [          47:0] se_cam_addr,
    output wire                  prx_cam_busy,
    output wire                  prx_cam_home,
    output wire                  prx_cam_wb,
    output wire [           6:0] prx_cam_wb_entry,
    output wire [           1:0] prx_cam_wb_link,
    output wire                  prx_cam_wb_home,
    output wire [PRESENCE_W-1:0] prx_cam_grant,
    input  wire                  se_wb_take_valid,
    input  wire [           6:0] se_wb_take_entry,
    output wire                  prx_wb_data_valid,
    output wire [         511:0] prx_wb_data,
    output wire [          47:0] prx_sq_addr,
    input  wire                  se_sq_hit,
    output wire                  prx_grant_free_valid,
    output wire [          47:0] prx_grant_free_addr,
    output wire [           1:0] prx_grant_free_link,
    output reg                   prx_wb_done_valid,
    output reg  [          47:0] prx_wb_done_addr,
    output reg                   prx_busy_end_valid,
    output reg  [          47:0] prx_busy_end_addr,
    input  wire                  se_local_done_valid,
    input  wire [          47:0] se_local_done_addr,
    // Error report
    output reg                   err_valid,
    output reg  [           3:0] err_kind,
    output reg  [          47:0] err_addr,
    output reg  [           9:0] err_id,
    output reg  [           1:0] err_link
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mcb_defs.vh"
  `include "mcb_flit.vh"
  `include "mcb_csr_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer IndexW = $clog2(ENTRIES);
  localparam integer GrantW = $clog2(GRANT_ENTRIES);
  localparam integer LineW = MCB_LINE_ADDR_W;
  localparam integer RetryPass = 3;
  localparam integer PassW = 2;
  localparam integer UseU = (PRESENCE_W > 1) ? 1 : 0;

  // Filter operations and answers
  localparam [1:0] FltAlloc = 2'd0;
  localparam [1:0] FltUpdate = 2'd1;
  localparam [1:0] FltRelease = 2'd2;
  localparam [1:0] FltHit = 2'd0;
  localparam [1:0] FltVictim = 2'd2;
  localparam [1:0] FltRetry = 2'd3;

  // Entry fields
  reg     [              LineW-1:0] ent_line_q            [0:ENTRIES-1];
  reg     [                    1:0] ent_link_q            [0:ENTRIES-1];
  reg     [                    2:0] ent_op_q              [0:ENTRIES-1];
  reg     [                    9:0] ent_txnid_q           [0:ENTRIES-1];
  reg     [             GrantW-1:0] ent_grant_q           [0:ENTRIES-1];
  reg     [                    9:0] ent_dbid_q            [0:ENTRIES-1];
  reg     [                    1:0] ent_state_q           [0:ENTRIES-1];
  reg     [              LineW-1:0] ent_victim_line_q     [0:ENTRIES-1];
  reg     [         PRESENCE_W-1:0] ent_victim_pres_q     [0:ENTRIES-1];
  reg     [                    1:0] ent_fop_q             [0:ENTRIES-1];
  reg     [            ENTRIES-1:0] ent_err_q;

  // Entry state
  reg     [            ENTRIES-1:0] ent_valid_q;
  reg     [            ENTRIES-1:0] ent_bad_q;
  reg     [            ENTRIES-1:0] ent_active_q;
  reg     [            ENTRIES-1:0] ent_retry_q;
  reg     [            ENTRIES-1:0] ent_taken_q;
  reg     [            ENTRIES-1:0] ent_alloc_done_q;
  reg     [            ENTRIES-1:0] ent_alloc_wait_q;
  reg     [            ENTRIES-1:0] ent_backinv_q;
  reg     [            ENTRIES-1:0] ent_victim_wb_q;
  reg     [            ENTRIES-1:0] ent_victim_sent_q;
  reg     [            ENTRIES-1:0] ent_granted_q;
  reg     [            ENTRIES-1:0] ent_decided_q;
  reg     [            ENTRIES-1:0] ent_ack_sent_q;
  reg     [            ENTRIES-1:0] ent_data_sent_q;
  reg     [            ENTRIES-1:0] ent_released_q;
  reg     [            ENTRIES-1:0] ent_reserved_q;
  reg     [            ENTRIES-1:0] ent_presented_q;
  reg     [            ENTRIES-1:0] ent_rsp_sent_q;
  reg     [            ENTRIES-1:0] ent_freeing_q;

  // Work waiting for a shared output
  reg     [          2*ENTRIES-1:0] req_flag_q;
  reg     [          2*ENTRIES-1:0] wd_flag_q;
  reg     [            ENTRIES-1:0] flt_flag_q;
  reg     [            ENTRIES-1:0] mark_flag_q;
  reg     [            ENTRIES-1:0] se_flag_q;
  reg     [            ENTRIES-1:0] rsp_flag_q;
  reg     [            ENTRIES-1:0] ack_flag_q;
  reg     [            ENTRIES-1:0] held_flag_q;
  reg     [            ENTRIES-1:0] ent_deciding_q;
  reg     [            ENTRIES-1:0] ent_decide;

  // Entry classes
  reg     [            ENTRIES-1:0] ent_read;
  reg     [            ENTRIES-1:0] ent_wb;
  reg     [            ENTRIES-1:0] ent_evict;
  reg     [            ENTRIES-1:0] ent_waiting;
  reg     [            ENTRIES-1:0] ent_finished;

  // Wake and pick-clear vectors
  reg     [            ENTRIES-1:0] retry_clear;
  reg     [            ENTRIES-1:0] retry_wake;
  reg     [            ENTRIES-1:0] flt_clear;
  reg     [            ENTRIES-1:0] alloc_wake;

  // Input stage
  wire                              s0_new;
  wire                              s0_candidate;
  reg     [              PassW-1:0] retry_passed_q;
  wire                              retry_turn;
  wire    [                    4:0] s0_op;
  wire                              s0_op_good;
  wire    [              LineW-1:0] s0_line;
  wire                              entry_available;
  wire    [             IndexW-1:0] entry_index;
  wire    [               IndexW:0] entry_free_count;

  // Activation stage
  reg                               s1_valid_q;
  reg     [             IndexW-1:0] s1_index_q;
  reg     [              LineW-1:0] s1_line_q;
  reg     [                    1:0] s1_link_q;
  reg     [                    2:0] s1_op_q;
  reg                               s1_active_hit;
  reg                               s1_victim_hit;
  wire                              s1_grant_hold;
  wire                              s1_read;
  wire                              s1_live;
  wire                              s1_activate;
  wire                              s1_direct;
  wire                              grant_available;
  wire    [             GrantW-1:0] grant_index;

  // Picks
  wire                              retry_load;
  wire    [             IndexW-1:0] retry_load_index;
  wire                              retry_valid;
  wire    [             IndexW-1:0] retry_index;
  wire                              req_load;
  wire    [               IndexW:0] req_load_index;
  wire                              wd_load;
  wire    [               IndexW:0] wd_load_index;
  wire                              wd_valid;
  wire    [               IndexW:0] wd_index;
  wire                              wd_take;
  wire                              flt_load;
  wire    [             IndexW-1:0] flt_load_index;
  wire                              se_load;
  wire    [             IndexW-1:0] se_load_index;
  wire                              rsp_load;
  wire    [             IndexW-1:0] rsp_load_index;
  wire                              ack_load;
  wire    [             IndexW-1:0] ack_load_index;
  wire                              held_load;
  wire    [             IndexW-1:0] held_load_index;
  wire                              held_valid;
  wire    [             IndexW-1:0] held_index;
  wire                              held_take;
  wire                              decide_load;
  wire    [             IndexW-1:0] decide_load_index;
  wire                              decide_valid;
  wire    [             IndexW-1:0] decide_index;
  wire                              free_load;
  wire    [             IndexW-1:0] free_load_index;
  wire                              free_valid;
  wire    [             IndexW-1:0] free_index;
  wire                              free_advance;
  wire                              mark_load;
  wire    [             IndexW-1:0] mark_load_index;
  wire                              mark_valid;
  wire    [             IndexW-1:0] mark_index;
  wire                              home_dat_release;
  wire                              decide_release;

  // Responses
  wire    [             IndexW-1:0] flt_entry;
  wire                              flt_answer;
  wire    [             IndexW-1:0] done_entry;
  wire                              done_expected;
  wire    [             IndexW-1:0] home_rsp_entry;
  wire                              home_rsp_own_ok;
  wire                              home_rsp_victim_ok;
  wire    [             IndexW-1:0] home_dat_entry;
  wire                              home_dat_ok;
  wire                              home_dat_direct;
  wire                              home_dat_held;
  wire                              home_dat_take;
  wire                              home_dat_dirty_shared;
  wire    [                    1:0] home_dat_state;
  wire                              direct_ready;
  wire                              held_write_ready;
  wire    [             IndexW-1:0] take_entry;
  wire                              take_ok;
  wire                              ack_unknown;
  wire                              victim_write;
  wire                              link_write_ready;

  // Grant writes: 0 at a direct CompData, 1 at a deferred decision
  wire    [                    1:0] grant_write_valid;
  wire    [           2*GrantW-1:0] grant_write_index;
  wire    [            2*LineW-1:0] grant_write_line;
  wire    [                    3:0] grant_write_link;
  wire    [      GRANT_ENTRIES-1:0] grant_valid;
  wire    [GRANT_ENTRIES*LineW-1:0] grant_line;
  wire    [    GRANT_ENTRIES*2-1:0] grant_link;

  // Lookup vectors
  wire    [      ENTRIES*LineW-1:0] ent_line_flat;
  wire    [          ENTRIES*2-1:0] ent_link_flat;
  wire    [      ENTRIES*LineW-1:0] ent_victim_line_flat;
  wire                              victim_new_valid;

  wire    [          ENTRIES*3-1:0] ent_op_flat;
  wire    [         ENTRIES*10-1:0] ent_txnid_flat;
  wire    [         ENTRIES*10-1:0] ent_dbid_flat;
  wire    [          ENTRIES*2-1:0] ent_state_flat;
  wire    [          ENTRIES*2-1:0] ent_fop_flat;
  wire    [ ENTRIES*PRESENCE_W-1:0] ent_victim_pres_flat;
  wire                              req_fire_wd;
  wire    [               IndexW:0] req_fire_index;

  // Wake and retry
  reg                               wake_valid_q;
  reg     [              LineW-1:0] wake_line_q;
  reg                               victim_end_q;
  reg     [            ENTRIES-1:0] alloc_late_q;
  wire                              alloc_issue;
  wire    [             IndexW-1:0] alloc_issue_index;
  wire                              release_answer;

  // Header of the CompData sent to a requester
  reg     [                  127:0] direct_hdr;
  reg     [                  127:0] held_hdr;
  wire    [                    1:0] entry_link_of_held;

  // Free tag widened to a CA-B txnid, of which the upper bits are zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [                    9:0] mark_tag_wide;
  /* verilator lint_on UNUSEDSIGNAL */

  // Output holding
  wire                              req_out_free;

  integer                           i;
  genvar g;

  // Entry classes
  always @(*) begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      ent_read[i] = (ent_op_q[i] == MCB_LOP_READ_SHARED[2:0]) ||
          (ent_op_q[i] == MCB_LOP_READ_UNIQUE[2:0]) || (ent_op_q[i] == MCB_LOP_CLEAN_UNIQUE[2:0]);
      ent_wb[i] = (ent_op_q[i] == MCB_LOP_WRITE_BACK[2:0]);
      ent_evict[i] = (ent_op_q[i] == MCB_LOP_EVICT[2:0]);
      ent_waiting[i] = ent_valid_q[i] && !ent_active_q[i] && !ent_taken_q[i] && !ent_bad_q[i];
      ent_finished[i] = ent_valid_q[i] && !ent_freeing_q[i] && (ent_bad_q[i] ||
          (ent_read[i] && ent_decided_q[i] && ent_ack_sent_q[i] && ent_data_sent_q[i] &&
          ent_released_q[i] && !ent_victim_wb_q[i] && !ent_backinv_q[i]) ||
          ((ent_wb[i] || ent_evict[i]) && ent_rsp_sent_q[i]));
      ent_decide[i] = ent_valid_q[i] && ent_granted_q[i] && ent_alloc_done_q[i] &&
          !ent_decided_q[i] && !ent_deciding_q[i];
    end
  end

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
      retry_wake[i] = ent_waiting[i] && (prx_grant_free_valid || victim_end_q ||
          (wake_valid_q && (ent_line_q[i] == wake_line_q)) ||
          (se_local_done_valid && (ent_line_q[i] == se_local_done_addr[47:6])));
      alloc_wake[i] = ent_alloc_wait_q[i] && (release_answer || mark_valid);
    end
  end

  // Take a remote request into a free entry
  assign s0_op = lrx_req_hdr[MCB_HDR_OP_LSB+:MCB_LOP_W];
  assign s0_op_good = (s0_op >= MCB_LOP_READ_SHARED) && (s0_op <= MCB_LOP_EVICT);
  assign s0_line = lrx_req_hdr[MCB_HDR_ADDR_LSB+MCB_LINE_OFFSET_W+:LineW];
  assign lrx_req_ready = link_write_ready && !retry_turn;
  assign s0_new = lrx_req_valid && lrx_req_ready;
  assign s0_candidate = !s0_new && retry_valid;

  // Give a waiting entry the activation stage after RetryPass new requests went ahead of it.
  // The link input stalls for that cycle, so continuous input cannot starve a retry.
  assign retry_turn = retry_valid && (retry_passed_q == RetryPass[PassW-1:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_passed_q <= {PassW{1'b0}};
    end else if (s0_candidate) begin
      retry_passed_q <= {PassW{1'b0}};
    end else if (retry_valid && s0_new) begin
      retry_passed_q <= retry_passed_q + 1'b1;
    end
  end
  assign prx_sq_addr = s0_new ? {s0_line, 6'd0} : {ent_line_q[retry_index], 6'd0};

  mcb_in_proxy_free #(
      .N(ENTRIES)
  ) u_entry_free (
      .clk       (clk),
      .rst_n     (rst_n),
      .pop       (s0_new),
      .available (entry_available),
      .pop_index (entry_index),
      .push      (free_valid && free_advance),
      .push_index(free_index),
      .count     (entry_free_count)
  );

  // Activation stage register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_index_q <= {IndexW{1'b0}};
      s1_line_q  <= {LineW{1'b0}};
      s1_link_q  <= 2'd0;
      s1_op_q    <= 3'd0;
    end else begin
      s1_valid_q <= (s0_new && s0_op_good) || s0_candidate;
      if (s0_new) begin
        s1_index_q <= entry_index;
        s1_line_q  <= s0_line;
        s1_link_q  <= lrx_req_link;
        s1_op_q    <= s0_op[2:0];
      end else if (s0_candidate) begin
        s1_index_q <= retry_index;
        s1_line_q  <= ent_line_q[retry_index];
        s1_link_q  <= ent_link_q[retry_index];
        s1_op_q    <= ent_op_q[retry_index];
      end
    end
  end

  // Compare the line with every active transaction and back-invalidation
  always @(*) begin
    s1_active_hit = 1'b0;
    s1_victim_hit = flt_rsp_valid && (flt_rsp_status == FltVictim) &&
        (flt_rsp_victim_addr[47:6] == s1_line_q);
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (ent_valid_q[i] && ent_active_q[i] && (ent_line_q[i] == s1_line_q)) begin
        s1_active_hit = 1'b1;
      end
      if ((ent_backinv_q[i] || ent_victim_wb_q[i]) && (ent_victim_line_q[i] == s1_line_q)) begin
        s1_victim_hit = 1'b1;
      end
    end
  end

  // Activate when nothing holds the line and a grant entry is free for a read
  assign s1_read = (s1_op_q == MCB_LOP_READ_SHARED[2:0]) ||
      (s1_op_q == MCB_LOP_READ_UNIQUE[2:0]) || (s1_op_q == MCB_LOP_CLEAN_UNIQUE[2:0]);
  assign s1_live = s1_valid_q && ent_valid_q[s1_index_q] && !ent_active_q[s1_index_q] &&
      !ent_taken_q[s1_index_q] && !(se_wb_take_valid && (take_entry == s1_index_q));
  assign s1_activate = s1_live && !s1_active_hit && !s1_victim_hit && !s1_grant_hold &&
      !se_sq_hit && (!s1_read || grant_available);
  assign req_out_free = !prx_req_out_valid || prx_req_out_ready;
  assign s1_direct = s1_activate && s1_read && req_out_free;

  // Grant table
  mcb_in_proxy_grant #(
      .GRANT_ENTRIES(GRANT_ENTRIES),
      .WRITES       (2)
  ) u_grant (
      .clk          (clk),
      .rst_n        (rst_n),
      .reserve      (s1_activate && s1_read),
      .available    (grant_available),
      .reserve_index(grant_index),
      .write_valid  (grant_write_valid),
      .write_index  (grant_write_index),
      .write_line   (grant_write_line),
      .write_link   (grant_write_link),
      .ack_valid    (lrx_ack_valid),
      .ack_txnid    (lrx_ack_hdr[MCB_HDR_TXNID_LSB+:MCB_TXNID_W]),
      .ack_unknown  (ack_unknown),
      .check_line   (s1_line_q),
      .check_link   (s1_link_q),
      .check_hold   (s1_grant_hold),
      .grant_valid  (grant_valid),
      .grant_line   (grant_line),
      .grant_link   (grant_link),
      .free_valid   (prx_grant_free_valid),
      .free_addr    (prx_grant_free_addr),
      .free_link    (prx_grant_free_link)
  );

  assign lrx_ack_ready = 1'b1;

  // Decode the filter answer, the snoop completion and the home responses
  assign flt_entry = flt_rsp_tag[IndexW-1:0];
  assign flt_answer = flt_rsp_valid && ent_valid_q[flt_entry];
  assign release_answer = flt_answer && (ent_fop_q[flt_entry] == FltRelease);
  assign victim_new_valid = flt_answer && (ent_fop_q[flt_entry] == FltAlloc) &&
      (flt_rsp_status == FltVictim);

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
  assign prx_rsp_in_ready = 1'b1;

  assign home_dat_entry = prx_dat_in_txnid[IndexW-1:0];
  assign home_dat_ok = (prx_dat_in_opcode == MCB_DDAT_COMP_DATA) &&
      (prx_dat_in_txnid == entry_txnid(
      1'b0, home_dat_entry
  )) && ent_valid_q[home_dat_entry] && ent_active_q[home_dat_entry] && ent_read[home_dat_entry] &&
      !ent_granted_q[home_dat_entry];
  assign home_dat_direct = home_dat_ok && ent_alloc_done_q[home_dat_entry] && direct_ready;
  assign home_dat_held = home_dat_ok && !home_dat_direct && held_write_ready;
  assign prx_dat_in_ready = !home_dat_ok || home_dat_direct || held_write_ready;
  assign home_dat_take = prx_dat_in_valid && prx_dat_in_ready;
  assign home_dat_dirty_shared = (ent_op_q[home_dat_entry] == MCB_LOP_READ_SHARED[2:0]) &&
      (prx_dat_in_dirty || (prx_dat_in_state == MCB_STATE_M));
  assign home_dat_state = (ent_op_q[home_dat_entry] == MCB_LOP_READ_SHARED[2:0]) ?
      MCB_STATE_S : prx_dat_in_state;

  // End a read with RELEASE only when the set word changes: a reserved victim way, or U in 4S.
  // Every other read clears its busy mark through the free port and costs one filter operation.
  assign home_dat_release = (UseU != 0) || ent_reserved_q[home_dat_entry];
  assign decide_release = (UseU != 0) || ent_reserved_q[decide_index];

  assign take_entry = se_wb_take_entry[IndexW-1:0];
  assign take_ok = se_wb_take_valid && ent_waiting[take_entry] && ent_wb[take_entry];

  // Grant writes
  assign grant_write_valid = {decide_valid, home_dat_take && home_dat_direct};
  assign grant_write_index = {ent_grant_q[decide_index], ent_grant_q[home_dat_entry]};
  assign grant_write_line = {ent_line_q[decide_index], ent_line_q[home_dat_entry]};
  assign grant_write_link = {ent_link_q[decide_index], ent_link_q[home_dat_entry]};

  // Note busy marks freed while an ALLOC is in the filter. The filter compared the marks at
  // issue, so an ALLOC answered RETRY after such a free retries at once instead of waiting.
  assign alloc_issue = flt_req_valid && flt_req_ready;
  assign alloc_issue_index = flt_req_tag[IndexW-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_late_q <= {ENTRIES{1'b0}};
    end else begin
      alloc_late_q <= alloc_late_q | {ENTRIES{mark_valid}};
      if (alloc_issue) begin
        alloc_late_q[alloc_issue_index] <= 1'b0;
      end
    end
  end

  // Entry fields
  always @(posedge clk) begin
    if (s0_new) begin
      ent_line_q[entry_index]  <= s0_line;
      ent_link_q[entry_index]  <= lrx_req_link;
      ent_op_q[entry_index]    <= s0_op[2:0];
      ent_txnid_q[entry_index] <= lrx_req_hdr[MCB_HDR_TXNID_LSB+:MCB_TXNID_W];
    end
    if (s1_activate) begin
      ent_fop_q[s1_index_q] <= s1_read ? FltAlloc : FltUpdate;
      if (s1_read) begin
        ent_grant_q[s1_index_q] <= grant_index;
      end
    end
    if (victim_new_valid) begin
      ent_victim_line_q[flt_entry] <= flt_rsp_victim_addr[47:6];
      ent_victim_pres_q[flt_entry] <= flt_rsp_victim_presence;
    end
    if (home_dat_take && home_dat_ok) begin
      ent_dbid_q[home_dat_entry]  <= prx_dat_in_dbid;
      ent_state_q[home_dat_entry] <= home_dat_state;
    end
    if (home_dat_take && home_dat_direct) begin
      ent_fop_q[home_dat_entry] <= FltRelease;
    end
    if (decide_valid) begin
      ent_fop_q[decide_index] <= FltRelease;
    end
  end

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
      ent_rsp_sent_q    <= {ENTRIES{1'b0}};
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
      if (rsp_load) begin
        rsp_flag_q[rsp_load_index] <= 1'b0;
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
        ent_rsp_sent_q[entry_index]    <= 1'b0;
        ent_err_q[entry_index]         <= 1'b0;
        ent_deciding_q[entry_index]    <= 1'b0;
      end

      // Activation, with the read presented at once when the output is free
      if (s1_activate) begin
        ent_active_q[s1_index_q] <= 1'b1;
        flt_flag_q[s1_index_q]   <= 1'b1;
        if (s1_direct) begin
          ent_presented_q[s1_index_q] <= 1'b1;
        end else if (s1_read) begin
          req_flag_q[{1'b0, s1_index_q}] <= 1'b1;
        end
      end

      // Request offered to the local home
      if (req_load) begin
        if (req_load_index[IndexW]) begin
          ent_victim_sent_q[req_load_index[IndexW-1:0]] <= 1'b1;
        end else begin
          ent_presented_q[req_load_index[IndexW-1:0]] <= 1'b1;
        end
      end
      if (req_fire_wd) begin
        wd_flag_q[req_fire_index] <= 1'b1;
      end

      // Filter answers
      if (flt_answer) begin
        case (ent_fop_q[flt_entry])
          FltAlloc: begin
            if (flt_rsp_status == FltVictim) begin
              ent_reserved_q[flt_entry] <= 1'b1;
            end
            if ((flt_rsp_status == FltRetry) && (alloc_late_q[flt_entry] || mark_valid)) begin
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
            if (ent_wb[flt_entry] && (flt_rsp_status == FltHit) && ((flt_rsp_presence & link_bit(
                    ent_link_q[flt_entry]
                )) != {PRESENCE_W{1'b0}})) begin
              req_flag_q[{1'b0, flt_entry}] <= 1'b1;
            end else begin
              rsp_flag_q[flt_entry] <= 1'b1;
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
      if (ack_load) begin
        ent_ack_sent_q[ack_load_index] <= 1'b1;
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

      // WriteBack taken by a local snoop
      if (take_ok) begin
        ent_taken_q[take_entry] <= 1'b1;
        ent_retry_q[take_entry] <= 1'b0;
        rsp_flag_q[take_entry]  <= 1'b1;
      end

      // Comp to the requester
      if (rsp_load) begin
        ent_rsp_sent_q[rsp_load_index] <= 1'b1;
      end

      // Free
      if (free_valid && free_advance) begin
        ent_valid_q[free_index]   <= 1'b0;
        ent_active_q[free_index]  <= 1'b0;
        ent_freeing_q[free_index] <= 1'b0;
        ent_retry_q[free_index]   <= 1'b0;
      end
    end
  end

  // Wake the entries of a freed line, and every waiting entry when a victim is done with
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wake_valid_q <= 1'b0;
      wake_line_q  <= {LineW{1'b0}};
      victim_end_q <= 1'b0;
    end else begin
      wake_valid_q <= free_valid && free_advance;
      if (free_valid && free_advance) begin
        wake_line_q <= ent_line_q[free_index];
      end
      victim_end_q <= (done_expected && !se_done_data_valid) ||
          (prx_rsp_in_valid && home_rsp_victim_ok) ||
          (victim_new_valid && (flt_rsp_victim_presence == {PRESENCE_W{1'b0}}));
    end
  end

  // Announce the end of each back-invalidation, for the local snoops held on its line
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prx_busy_end_valid <= 1'b0;
      prx_busy_end_addr  <= 48'd0;
    end else begin
      prx_busy_end_valid <= done_expected;
      if (done_expected) begin
        prx_busy_end_addr <= {ent_victim_line_q[done_entry], 6'd0};
      end
    end
  end

  // Candidates for another activation attempt
  mcb_in_proxy_pick #(
      .N(ENTRIES)
  ) u_retry_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .request   (ent_retry_q & ent_waiting),
      .advance   (s0_candidate),
      .load      (retry_load),
      .load_index(retry_load_index),
      .pick_valid(retry_valid),
      .pick_index(retry_index)
  );

  // CA-B txnid: the entry, plus 128 for a victim WriteBack
  function automatic [9:0] entry_txnid(input victim, input [IndexW-1:0] index);
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the low seven bits are kept
    reg [IndexW+6:0] wide;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      wide = {7'd0, index};
      entry_txnid = {2'b00, victim, wide[6:0]};
    end
  endfunction

  // Presence bit of a link
  function automatic [PRESENCE_W-1:0] link_bit(input [1:0] link);
    integer k;
    begin
      link_bit = {PRESENCE_W{1'b0}};
      for (k = 0; k < PRESENCE_W; k = k + 1) begin
        if (link == k[1:0]) begin
          link_bit[k] = 1'b1;
        end
      end
    end
  endfunction

  // RSP or DAT header to a requester
  function automatic [127:0] response_hdr(input [4:0] opcode, input err, input [1:0] state,
                                          input [9:0] txnid, input [9:0] dbid);
    begin
      response_hdr = 128'd0;
      response_hdr[MCB_HDR_OP_LSB+:MCB_LOP_W] = opcode;
      response_hdr[MCB_HDR_ERR_BIT] = err;
      response_hdr[MCB_HDR_STATE_LSB+:MCB_STATE_W] = state;
      response_hdr[MCB_HDR_SRC_LSB+:MCB_SOCKET_W] = cfg_socket_id;
      response_hdr[MCB_HDR_TXNID_LSB+:MCB_TXNID_W] = txnid;
      response_hdr[MCB_HDR_DBID_LSB+:MCB_TXNID_W] = dbid;
    end
  endfunction

  // Output stages towards the local home, the filter, the snoop engine and the links
  mcb_in_proxy_issue #(
      .PRESENCE_W(PRESENCE_W),
      .ENTRIES   (ENTRIES)
  ) u_issue (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_socket_id     (cfg_socket_id),
      .ent_line          (ent_line_flat),
      .ent_victim_line   (ent_victim_line_flat),
      .ent_link          (ent_link_flat),
      .ent_op            (ent_op_flat),
      .ent_txnid         (ent_txnid_flat),
      .ent_dbid          (ent_dbid_flat),
      .ent_state         (ent_state_flat),
      .ent_fop           (ent_fop_flat),
      .ent_victim_pres   (ent_victim_pres_flat),
      .ent_wb            (ent_wb),
      .req_request       (req_flag_q),
      .flt_request       (flt_flag_q),
      .se_request        (se_flag_q),
      .rsp_request       (rsp_flag_q),
      .ack_request       (ack_flag_q),
      .direct_valid      (s1_direct),
      .direct_index      (s1_index_q),
      .direct_line       (s1_line_q),
      .direct_op         (s1_op_q),
      .req_load          (req_load),
      .req_load_index    (req_load_index),
      .req_fire_wd       (req_fire_wd),
      .req_fire_index    (req_fire_index),
      .flt_load          (flt_load),
      .flt_load_index    (flt_load_index),
      .se_load           (se_load),
      .se_load_index     (se_load_index),
      .rsp_load          (rsp_load),
      .rsp_load_index    (rsp_load_index),
      .ack_load          (ack_load),
      .ack_load_index    (ack_load_index),
      .prx_req_out_valid (prx_req_out_valid),
      .prx_req_out_ready (prx_req_out_ready),
      .prx_req_out_opcode(prx_req_out_opcode),
      .prx_req_out_addr  (prx_req_out_addr),
      .prx_req_out_txnid (prx_req_out_txnid),
      .prx_rsp_out_valid (prx_rsp_out_valid),
      .prx_rsp_out_ready (prx_rsp_out_ready),
      .prx_rsp_out_opcode(prx_rsp_out_opcode),
      .prx_rsp_out_txnid (prx_rsp_out_txnid),
      .prx_rsp_out_dbid  (prx_rsp_out_dbid),
      .prx_rsp_out_state (prx_rsp_out_state),
      .prx_rsp_out_err   (prx_rsp_out_err),
      .flt_req_valid     (flt_req_valid),
      .flt_req_ready     (flt_req_ready),
      .flt_req_op        (flt_req_op),
      .flt_req_addr      (flt_req_addr),
      .flt_req_tag       (flt_req_tag),
      .flt_req_set_mask  (flt_req_set_mask),
      .flt_req_clear_mask(flt_req_clear_mask),
      .flt_req_u_write   (flt_req_u_write),
      .flt_req_u_value   (flt_req_u_value),
      .se_req_valid      (se_req_valid),
      .se_req_ready      (se_req_ready),
      .se_req_kind       (se_req_kind),
      .se_req_addr       (se_req_addr),
      .se_req_targets    (se_req_targets),
      .se_req_fwd_link   (se_req_fwd_link),
      .se_req_fwd_txnid  (se_req_fwd_txnid),
      .se_req_entry      (se_req_entry),
      .ltx_rsp_valid     (ltx_rsp_valid),
      .ltx_rsp_ready     (ltx_rsp_ready),
      .ltx_rsp_hdr       (ltx_rsp_hdr),
      .ltx_rsp_link      (ltx_rsp_link)
  );

  // WriteData reads
  mcb_in_proxy_pick #(
      .N(2 * ENTRIES)
  ) u_wd_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .request   (wd_flag_q),
      .advance   (wd_take),
      .load      (wd_load),
      .load_index(wd_load_index),
      .pick_valid(wd_valid),
      .pick_index(wd_index)
  );

  // Deferred grant decisions
  mcb_in_proxy_pick #(
      .N(ENTRIES)
  ) u_decide_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .request   (ent_decide),
      .advance   (1'b1),
      .load      (decide_load),
      .load_index(decide_load_index),
      .pick_valid(decide_valid),
      .pick_index(decide_index)
  );

  // Busy-mark frees, one per cycle, sent after the grant is decided
  mcb_in_proxy_pick #(
      .N(ENTRIES)
  ) u_mark_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .request   (mark_flag_q),
      .advance   (1'b1),
      .load      (mark_load),
      .load_index(mark_load_index),
      .pick_valid(mark_valid),
      .pick_index(mark_index)
  );

  assign mark_tag_wide  = entry_txnid(1'b0, mark_index);
  assign flt_free_valid = mark_valid;
  assign flt_free_tag   = mark_tag_wide[7:0];

  // Held CompData reads
  mcb_in_proxy_pick #(
      .N(ENTRIES)
  ) u_held_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .request   (held_flag_q),
      .advance   (held_take),
      .load      (held_load),
      .load_index(held_load_index),
      .pick_valid(held_valid),
      .pick_index(held_index)
  );

  always @(*) begin
    direct_hdr = response_hdr(
      MCB_LOP_COMP_DATA,
      prx_dat_in_err,
      home_dat_state,
      ent_txnid_q[home_dat_entry],
      grant_dbid(
        ent_grant_q[home_dat_entry])
    );
    held_hdr = response_hdr(
      MCB_LOP_COMP_DATA,
      ent_err_q[held_index],
      ent_state_q[held_index],
      ent_txnid_q[held_index],
      grant_dbid(
        ent_grant_q[held_index])
    );
  end

  assign entry_link_of_held = ent_link_q[held_index];

  // Grant index as a dbid
  function automatic [9:0] grant_dbid(input [GrantW-1:0] index);
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the low ten bits are kept
    reg [GrantW+9:0] wide;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      wide = {10'd0, index};
      grant_dbid = wide[9:0];
    end
  endfunction

  // Line buffers
  mcb_in_proxy_data #(
      .ENTRIES(ENTRIES)
  ) u_data (
      .clk               (clk),
      .rst_n             (rst_n),
      .link_write_valid  (s0_new && (s0_op == MCB_LOP_WRITE_BACK)),
      .link_write_index  (entry_index),
      .link_write_data   (lrx_req_data),
      .link_write_ready  (link_write_ready),
      .take_valid        (take_ok),
      .take_index        (take_entry),
      .prx_wb_data_valid (prx_wb_data_valid),
      .prx_wb_data       (prx_wb_data),
      .victim_write_valid(victim_write),
      .victim_write_index(done_entry),
      .victim_write_data (se_done_data),
      .direct_valid      (prx_dat_in_valid && home_dat_direct),
      .direct_hdr        (direct_hdr),
      .direct_data       (prx_dat_in_data),
      .direct_link       (ent_link_q[home_dat_entry]),
      .direct_ready      (direct_ready),
      .held_write_valid  (prx_dat_in_valid && home_dat_held),
      .held_write_index  (home_dat_entry),
      .held_write_data   (prx_dat_in_data),
      .held_write_ready  (held_write_ready),
      .held_read_valid   (held_valid),
      .held_read_index   (held_index),
      .held_read_hdr     (held_hdr),
      .held_read_link    (entry_link_of_held),
      .held_read_take    (held_take),
      .wd_read_valid     (wd_valid),
      .wd_read_index     (wd_index),
      .wd_read_take      (wd_take),
      .ltx_dat_valid     (ltx_dat_valid),
      .ltx_dat_ready     (ltx_dat_ready),
      .ltx_dat_hdr       (ltx_dat_hdr),
      .ltx_dat_data      (ltx_dat_data),
      .ltx_dat_link      (ltx_dat_link),
      .prx_dat_out_valid (prx_dat_out_valid),
      .prx_dat_out_ready (prx_dat_out_ready),
      .prx_dat_out_opcode(prx_dat_out_opcode),
      .prx_dat_out_txnid (prx_dat_out_txnid),
      .prx_dat_out_dbid  (prx_dat_out_dbid),
      .prx_dat_out_state (prx_dat_out_state),
      .prx_dat_out_dirty (prx_dat_out_dirty),
      .prx_dat_out_err   (prx_dat_out_err),
      .prx_dat_out_data  (prx_dat_out_data)
  );

  // Free finished entries one per cycle, returning the REQ credit
  mcb_in_proxy_pick #(
      .N(ENTRIES)
  ) u_free_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .request   (ent_finished),
      .advance   (free_advance),
      .load      (free_load),
      .load_index(free_load_index),
      .pick_valid(free_valid),
      .pick_index(free_index)
  );

  // A victim Comp owns the WriteBack release broadcast, so a WriteBack entry frees a cycle later
  assign free_advance = !(prx_rsp_in_valid && home_rsp_victim_ok && ent_wb[free_index]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_credit_free   <= {NUM_LINKS{1'b0}};
      prx_wb_done_valid <= 1'b0;
      prx_wb_done_addr  <= 48'd0;
    end else begin
      req_credit_free <= (free_valid && free_advance) ? credit_bit(
          ent_link_q[free_index]
      ) : {NUM_LINKS{1'b0}};
      prx_wb_done_valid <= 1'b0;
      if (prx_rsp_in_valid && home_rsp_victim_ok) begin
        prx_wb_done_valid <= 1'b1;
        prx_wb_done_addr  <= {ent_victim_line_q[home_rsp_entry], 6'd0};
      end else if (free_valid && free_advance && ent_wb[free_index] && ent_active_q[free_index]) begin
        prx_wb_done_valid <= 1'b1;
        prx_wb_done_addr  <= {ent_line_q[free_index], 6'd0};
      end
    end
  end

  // Credit return bit of a link
  function automatic [NUM_LINKS-1:0] credit_bit(input [1:0] link);
    integer k;
    begin
      credit_bit = {NUM_LINKS{1'b0}};
      for (k = 0; k < NUM_LINKS; k = k + 1) begin
        if (link == k[1:0]) begin
          credit_bit[k] = 1'b1;
        end
      end
    end
  endfunction

  // Snoop lookup
  generate
    for (g = 0; g < ENTRIES; g = g + 1) begin : g_flat
      assign ent_op_flat[3*g+:3] = ent_op_q[g];
      assign ent_txnid_flat[10*g+:10] = ent_txnid_q[g];
      assign ent_dbid_flat[10*g+:10] = ent_dbid_q[g];
      assign ent_state_flat[2*g+:2] = ent_state_q[g];
      assign ent_fop_flat[2*g+:2] = ent_fop_q[g];
      assign ent_victim_pres_flat[PRESENCE_W*g+:PRESENCE_W] = ent_victim_pres_q[g];
      assign ent_line_flat[LineW*g+:LineW] = ent_line_q[g];
      assign ent_link_flat[2*g+:2] = ent_link_q[g];
      assign ent_victim_line_flat[LineW*g+:LineW] = ent_victim_line_q[g];
    end
  endgenerate

  // A victim that no socket holds needs no back-invalidation, so local snoops do not wait on it
  mcb_in_proxy_cam #(
      .ENTRIES      (ENTRIES),
      .GRANT_ENTRIES(GRANT_ENTRIES),
      .PRESENCE_W   (PRESENCE_W)
  ) u_cam (
      .clk             (clk),
      .rst_n           (rst_n),
      .se_cam_valid    (se_cam_valid),
      .se_cam_addr     (se_cam_addr),
      .ent_line        (ent_line_flat),
      .ent_link        (ent_link_flat),
      .ent_victim_line (ent_victim_line_flat),
      .ent_home        (ent_valid_q & ent_active_q & ent_read),
      .ent_wb_wait     (ent_waiting & ent_wb),
      .ent_wb_home     (ent_valid_q & ent_active_q & ent_wb),
      .ent_victim_busy (ent_backinv_q),
      .ent_victim_wb   (ent_victim_wb_q),
      .victim_new_valid(victim_new_valid && (flt_rsp_victim_presence != {PRESENCE_W{1'b0}})),
      .victim_new_line (flt_rsp_victim_addr[47:6]),
      .grant_valid     (grant_valid),
      .grant_line      (grant_line),
      .grant_link      (grant_link),
      .prx_cam_busy    (prx_cam_busy),
      .prx_cam_home    (prx_cam_home),
      .prx_cam_wb      (prx_cam_wb),
      .prx_cam_wb_entry(prx_cam_wb_entry),
      .prx_cam_wb_link (prx_cam_wb_link),
      .prx_cam_wb_home (prx_cam_wb_home),
      .prx_cam_grant   (prx_cam_grant)
  );

  // Error reports, one per cycle by fixed priority
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid <= 1'b0;
      err_kind  <= MCB_ERR_NONE;
      err_addr  <= 48'd0;
      err_id    <= 10'd0;
      err_link  <= 2'd0;
    end else begin
      err_valid <= 1'b0;
      if (lrx_ack_valid && ack_unknown) begin
        err_valid <= 1'b1;
        err_kind  <= MCB_ERR_PROTOCOL;
        err_addr  <= 48'd0;
        err_id    <= lrx_ack_hdr[MCB_HDR_TXNID_LSB+:MCB_TXNID_W];
        err_link  <= lrx_ack_link;
      end else if (s0_new && !s0_op_good) begin
        err_valid <= 1'b1;
        err_kind  <= MCB_ERR_PROTOCOL;
        err_addr  <= {s0_line, 6'd0};
        err_id    <= lrx_req_hdr[MCB_HDR_TXNID_LSB+:MCB_TXNID_W];
        err_link  <= lrx_req_link;
      end else if (home_dat_take && !home_dat_ok) begin
        err_valid <= 1'b1;
        err_kind  <= MCB_ERR_PROTOCOL;
        err_addr  <= 48'd0;
        err_id    <= prx_dat_in_txnid;
        err_link  <= 2'd0;
      end else if (prx_rsp_in_valid && !home_rsp_own_ok && !home_rsp_victim_ok) begin
        err_valid <= 1'b1;
        err_kind  <= MCB_ERR_PROTOCOL;
        err_addr  <= 48'd0;
        err_id    <= prx_rsp_in_txnid;
        err_link  <= 2'd0;
      end else if (home_dat_take && home_dat_ok && home_dat_dirty_shared) begin
        err_valid <= 1'b1;
        err_kind  <= MCB_ERR_DIRTY_SHARED;
        err_addr  <= {ent_line_q[home_dat_entry], 6'd0};
        err_id    <= prx_dat_in_txnid;
        err_link  <= ent_link_q[home_dat_entry];
      end else if ((se_done_valid && !done_expected) || (se_wb_take_valid && !take_ok)) begin
        err_valid <= 1'b1;
        err_kind  <= MCB_ERR_PROTOCOL;
        err_addr  <= 48'd0;
        err_id    <= se_done_valid ? {3'd0, se_done_entry} : {3'd0, se_wb_take_entry};
        err_link  <= 2'd0;
      end else if (flt_answer && (ent_fop_q[flt_entry] == FltAlloc) && (flt_rsp_status == FltHit) &&
                   ((flt_rsp_presence & ~link_bit(
              ent_link_q[flt_entry]
          )) != {PRESENCE_W{1'b0}})) begin
        // The remote phase is not built, so a read meeting another remote holder is reported
        err_valid <= 1'b1;
        err_kind  <= MCB_ERR_PROTOCOL;
        err_addr  <= {ent_line_q[flt_entry], 6'd0};
        err_id    <= entry_txnid(1'b0, flt_entry);
        err_link  <= ent_link_q[flt_entry];
      end
    end
  end

  // Inputs this build does not use: link-down completion, and the remote-phase answers (4S)
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = &{
    1'b0,
    link_down,
    lrx_req_hdr[127:MCB_HDR_ADDR_LSB+MCB_ADDR_W],
    lrx_req_hdr[MCB_HDR_ADDR_LSB+MCB_LINE_OFFSET_W-1:MCB_HDR_TXNID_LSB+MCB_TXNID_W],
    lrx_req_hdr[MCB_HDR_TXNID_LSB-1:MCB_LOP_W],
    flt_rsp_victim_addr[5:0],
    lrx_ack_hdr,
    prx_rsp_in_opcode,
    prx_rsp_in_txnid,
    prx_rsp_in_dbid,
    prx_rsp_in_state,
    prx_rsp_in_err,
    prx_dat_in_opcode,
    flt_rsp_tag,
    flt_rsp_u,
    flt_rsp_victim_u,
    se_done_entry,
    se_done_fwd_sent,
    se_done_dirty,
    se_wb_take_entry,
    entry_available,
    entry_free_count,
    retry_load_index,
    se_local_done_addr[5:0]
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
