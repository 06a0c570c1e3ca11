// Inbound proxy

module mcb_in_proxy #(
    parameter integer NUM_LINKS = 1,
    parameter integer PRESENCE_W = NUM_LINKS,
    parameter integer ENTRIES = 128,
    parameter integer GRANT_ENTRIES = 128,
    parameter integer FILTER_SETS = 4096
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire [                    1:0] cfg_socket_id,
    input  wire [          NUM_LINKS-1:0] link_down,
    // CA-B request leaving the die REQ output skid
    input  wire                           die_req_out_taken,
    // Remote requests and CompAcks from the links
    input  wire                           lrx_req_valid,
    output wire                           lrx_req_ready,
    input  wire [                  127:0] lrx_req_hdr,
    input  wire [                  511:0] lrx_req_data,
    input  wire [                    1:0] lrx_req_link,
    input  wire                           lrx_ack_valid,
    output wire                           lrx_ack_ready,
    input  wire [                  127:0] lrx_ack_hdr,
    input  wire [                    1:0] lrx_ack_link,
    // Comp and CompData to the links
    output wire                           ltx_rsp_valid,
    input  wire                           ltx_rsp_ready,
    output wire [                  127:0] ltx_rsp_hdr,
    output wire [                    1:0] ltx_rsp_link,
    output wire                           ltx_dat_valid,
    input  wire                           ltx_dat_ready,
    output wire [                  127:0] ltx_dat_hdr,
    output wire [                  511:0] ltx_dat_data,
    output wire [                    1:0] ltx_dat_link,
    output wire [          NUM_LINKS-1:0] req_credit_free,
    // CA-B towards the local home
    output wire                           prx_req_out_valid,
    input  wire                           prx_req_out_ready,
    output wire [                    2:0] prx_req_out_opcode,
    output wire [                   47:0] prx_req_out_addr,
    output wire [                    9:0] prx_req_out_txnid,
    output wire                           prx_rsp_out_valid,
    input  wire                           prx_rsp_out_ready,
    output wire [                    1:0] prx_rsp_out_opcode,
    output wire [                    9:0] prx_rsp_out_txnid,
    output wire [                    9:0] prx_rsp_out_dbid,
    output wire [                    1:0] prx_rsp_out_state,
    output wire                           prx_rsp_out_err,
    output wire [                    6:0] prx_rsp_out_entry,
    output wire                           prx_dat_out_valid,
    input  wire                           prx_dat_out_ready,
    output wire [                    1:0] prx_dat_out_opcode,
    output wire [                    9:0] prx_dat_out_txnid,
    output wire [                    9:0] prx_dat_out_dbid,
    output wire [                    1:0] prx_dat_out_state,
    output wire                           prx_dat_out_dirty,
    output wire                           prx_dat_out_err,
    output wire [                  511:0] prx_dat_out_data,
    // CompAck and WriteData transferred to the die
    input  wire                           fab_ack_sent_valid,
    input  wire [                    6:0] fab_ack_sent_entry,
    input  wire                           fab_wd_sent_valid,
    input  wire [                    6:0] fab_wd_sent_entry,
    input  wire                           prx_rsp_in_valid,
    output wire                           prx_rsp_in_ready,
    input  wire [                    1:0] prx_rsp_in_opcode,
    input  wire [                    9:0] prx_rsp_in_txnid,
    input  wire [                    9:0] prx_rsp_in_dbid,
    input  wire [                    1:0] prx_rsp_in_state,
    input  wire                           prx_rsp_in_err,
    input  wire                           prx_dat_in_valid,
    output wire                           prx_dat_in_ready,
    input  wire [                    1:0] prx_dat_in_opcode,
    input  wire [                    9:0] prx_dat_in_txnid,
    input  wire [                    9:0] prx_dat_in_dbid,
    input  wire [                    1:0] prx_dat_in_state,
    input  wire                           prx_dat_in_dirty,
    input  wire                           prx_dat_in_err,
    input  wire [                  511:0] prx_dat_in_data,
    // Filter
    output wire                           flt_req_valid,
    input  wire                           flt_req_ready,
    output wire [                    1:0] flt_req_op,
    output wire [                   47:0] flt_req_addr,
    output wire [                    7:0] flt_req_tag,
    output wire [         PRESENCE_W-1:0] flt_req_set_mask,
    output wire [         PRESENCE_W-1:0] flt_req_clear_mask,
    output wire                           flt_req_u_write,
    output wire                           flt_req_u_value,
    output wire                           flt_req_mark,
    output wire                           flt_req_unmark,
    // Victim veto for the ALLOC in the filter's address stage
    input  wire                           flt_check_valid,
    input  wire [$clog2(FILTER_SETS)-1:0] flt_check_set,
    input  wire [                    7:0] flt_check_tag,
    output wire                           prx_victim_block,
    output wire                           flt_free_valid,
    output wire [                    7:0] flt_free_tag,
    input  wire                           flt_rsp_valid,
    input  wire [                    7:0] flt_rsp_tag,
    input  wire [                    1:0] flt_rsp_status,
    input  wire [         PRESENCE_W-1:0] flt_rsp_presence,
    input  wire                           flt_rsp_u,
    input  wire [                   47:0] flt_rsp_victim_addr,
    input  wire [         PRESENCE_W-1:0] flt_rsp_victim_presence,
    input  wire                           flt_rsp_victim_u,
    // Snoop engine requests and completions
    output wire                           se_req_valid,
    input  wire                           se_req_ready,
    output wire [                    1:0] se_req_kind,
    output wire [                   47:0] se_req_addr,
    output wire [         PRESENCE_W-1:0] se_req_targets,
    output wire [                    1:0] se_req_fwd_link,
    output wire [                    9:0] se_req_fwd_txnid,
    output wire [                    6:0] se_req_entry,
    input  wire                           se_done_valid,
    input  wire [                    6:0] se_done_entry,
    input  wire                           se_done_fwd_sent,
    input  wire [                    1:0] se_done_fwd_socket,
    input  wire                           se_done_dirty,
    input  wire                           se_done_data_valid,
    input  wire [                  511:0] se_done_data,
    // Snoop engine lookup
    input  wire                           se_cam_valid,
    input  wire [                   47:0] se_cam_addr,
    output wire                           prx_cam_busy,
    output wire [         PRESENCE_W-1:0] prx_cam_home,
    output wire [         PRESENCE_W-1:0] prx_cam_wb,
    output wire [       PRESENCE_W*7-1:0] prx_cam_wb_entry,
    output wire                           prx_cam_wb_home,
    output wire                           prx_cam_write,
    output wire [         PRESENCE_W-1:0] prx_cam_write_clear,
    output wire [         PRESENCE_W-1:0] prx_cam_grant,
    input  wire                           se_wb_take_valid,
    input  wire [                    6:0] se_wb_take_entry,
    output wire                           prx_wb_data_valid,
    output wire [                  511:0] prx_wb_data,
    output wire [                   47:0] prx_sq_addr,
    input  wire                           se_sq_hit,
    output wire                           prx_grant_free_valid,
    output wire [                   47:0] prx_grant_free_addr,
    output wire [                    1:0] prx_grant_free_link,
    output wire                           prx_wb_done_valid,
    output wire [                   47:0] prx_wb_done_addr,
    output wire                           prx_busy_end_valid,
    output wire [                   47:0] prx_busy_end_addr,
    output reg                            prx_release_valid,
    output reg  [                   47:0] prx_release_addr,
    input  wire                           se_local_done_valid,
    input  wire [                   47:0] se_local_done_addr,
    input  wire [         PRESENCE_W-1:0] se_local_done_clear,
    // Error report
    output wire [                    5:0] err_valid,
    output wire [                   23:0] err_kind,
    output wire [                  287:0] err_addr,
    output wire [                   59:0] err_id,
    output wire [                   11:0] err_link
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
  localparam integer UseU = (PRESENCE_W > 1) ? 1 : 0;
  localparam [1:0] FltAlloc = 2'd0;
  localparam [1:0] FltRelease = 2'd2;
  localparam [1:0] FltRetry = 2'd3;

  // Victim veto
  wire                           first_answer;
  wire                           veto_retry;
  wire                           alloc_answer;
  wire                           alloc_refused;
  wire                           alloc_served;
  wire [            ENTRIES-1:0] set_wake;

  // Entry fields
  wire [      ENTRIES*LineW-1:0] ent_line;
  wire [          ENTRIES*2-1:0] ent_link;
  wire [          ENTRIES*3-1:0] ent_op;
  wire [         ENTRIES*10-1:0] ent_txnid;
  wire [     ENTRIES*GrantW-1:0] ent_grant;
  wire [         ENTRIES*10-1:0] ent_dbid;
  wire [          ENTRIES*2-1:0] ent_state;
  wire [          ENTRIES*2-1:0] ent_home_state;
  wire [      ENTRIES*LineW-1:0] ent_victim_line;
  wire [ ENTRIES*PRESENCE_W-1:0] ent_victim_pres;
  wire [          ENTRIES*2-1:0] ent_fop;

  // Entry state
  wire [            ENTRIES-1:0] ent_valid_q;
  wire [            ENTRIES-1:0] ent_active_q;
  wire [            ENTRIES-1:0] ent_taken_q;
  wire [            ENTRIES-1:0] ent_backinv_q;
  wire [            ENTRIES-1:0] ent_victim_wb_q;
  wire [            ENTRIES-1:0] ent_decided_q;
  wire [            ENTRIES-1:0] ent_home_read;
  wire [            ENTRIES-1:0] ent_alloc_done_q;
  wire [            ENTRIES-1:0] ent_granted_q;
  wire [            ENTRIES-1:0] ent_reserved_q;
  wire [            ENTRIES-1:0] ent_released_q;
  wire [            ENTRIES-1:0] ent_err_q;
  wire [            ENTRIES-1:0] ent_presented_q;
  wire [            ENTRIES-1:0] ent_checked_q;
  wire [            ENTRIES-1:0] ent_takeable;
  wire [            ENTRIES-1:0] ent_read;
  wire [            ENTRIES-1:0] ent_wb;
  wire [            ENTRIES-1:0] retry_request;
  wire [            ENTRIES-1:0] ent_write_wait;

  // Work waiting for a shared output
  wire [          2*ENTRIES-1:0] req_flag_q;
  wire [            ENTRIES-1:0] flt_flag_q;
  wire [            ENTRIES-1:0] se_flag_q;
  wire [            ENTRIES-1:0] rsp_flag_q;
  wire [            ENTRIES-1:0] ack_flag_q;

  // Intake and activation
  wire                           s0_new;
  wire                           s0_candidate;
  wire [                    4:0] s0_op;
  wire                           s0_op_good;
  wire                           s0_read;
  wire [              LineW-1:0] s0_line;
  wire [                    9:0] s0_txnid;
  wire                           entry_available;
  wire [             IndexW-1:0] entry_index;
  wire [               IndexW:0] entry_free_count;
  wire                           retry_load;
  wire [             IndexW-1:0] retry_load_index;
  wire                           retry_valid;
  wire [             IndexW-1:0] s1_index_q;
  wire [              LineW-1:0] s1_line_q;
  wire [                    1:0] s1_link_q;
  wire [                    2:0] s1_op_q;
  wire                           s1_read;
  wire                           s1_activate;
  wire                           s1_direct;
  wire                           s1_grant_hold;
  wire                           s1_grant_wait;
  wire                           grant_retire;
  wire                           rsp_in_take;
  wire                           ack_take;
  wire                           line_read_err;
  wire [             IndexW-1:0] line_read_err_index;
  wire [             IndexW-1:0] line_read_index;
  wire [              LineW-1:0] line_read;
  wire                           grant_available;
  wire [             GrantW-1:0] grant_index;
  wire                           req_out_free;

  // Picks
  wire                           req_load;
  wire [               IndexW:0] req_load_index;
  wire                           req_fire_wd;
  wire [               IndexW:0] req_fire_index;
  wire                           req_offer;
  wire [             IndexW-1:0] req_offer_index;
  wire                           req_recheck;
  wire [             IndexW-1:0] req_pick_entry;
  wire                           offer_clear;
  wire [              LineW-1:0] offer_line;
  wire                           offer_lookup_hit;
  wire                           flt_load;
  wire [             IndexW-1:0] flt_load_index;
  wire                           se_load;
  wire [             IndexW-1:0] se_load_index;
  wire                           rsp_take;
  wire [             IndexW-1:0] rsp_take_index;
  wire                           ack_load;
  wire [             IndexW-1:0] ack_load_index;
  wire                           wd_valid;
  wire [               IndexW:0] wd_index;
  wire                           wd_take;
  wire                           held_valid;
  wire [             IndexW-1:0] held_index;
  wire                           held_take;
  wire                           decide_valid;
  wire [             IndexW-1:0] decide_index;
  wire                           mark_valid;
  wire [             IndexW-1:0] mark_index;
  wire                           free_valid;
  wire [             IndexW-1:0] free_index;
  wire                           free_advance;

  // Decoded answers
  wire [             IndexW-1:0] flt_entry;
  wire                           flt_answer;
  wire                           victim_new_valid;
  wire                           victim_backinv_valid;
  wire [             IndexW-1:0] done_entry;
  wire                           done_expected;
  wire                           victim_write;
  wire [             IndexW-1:0] home_rsp_entry;
  wire                           home_rsp_own_ok;
  wire                           home_rsp_victim_ok;
  wire [             IndexW-1:0] home_dat_entry;
  wire                           home_dat_ok;
  wire                           home_dat_direct;
  wire                           home_dat_held;
  wire                           home_dat_take;
  wire                           home_dat_dirty_shared;
  wire [                    1:0] home_dat_state;
  wire [             IndexW-1:0] take_entry;
  wire                           take_ok;
  wire                           direct_ready;
  wire                           held_write_ready;
  wire                           link_write_ready;
  wire                           ack_unknown;

  // Grant table
  wire [                    2:0] grant_write_valid;
  wire [           3*GrantW-1:0] grant_write_index;
  wire [      GRANT_ENTRIES-1:0] grant_valid;
  wire [GRANT_ENTRIES*LineW-1:0] grant_line;
  wire [    GRANT_ENTRIES*2-1:0] grant_link;

  // Remote phase (4S)
  wire                           s1_present;
  wire                           remote_present;
  wire                           direct_valid;
  wire [             IndexW-1:0] direct_index;
  wire [              LineW-1:0] direct_line;
  wire [                    2:0] direct_op;
  wire                           remote_alloc;
  wire                           remote_start;
  wire                           remote_home_alloc;
  wire                           remote_home_done;
  wire                           remote_end;
  wire                           remote_grant;
  wire                           remote_comp;
  wire                           remote_data;
  wire [            ENTRIES-1:0] ent_remote;
  wire [          ENTRIES*2-1:0] ent_remote_kind;
  wire [ ENTRIES*PRESENCE_W-1:0] ent_remote_targets;
  wire [ ENTRIES*PRESENCE_W-1:0] ent_remote_clear;
  wire [            ENTRIES-1:0] ent_remote_data;
  wire [          ENTRIES*2-1:0] ent_remote_fwd_socket;
  wire [         ENTRIES*10-1:0] ent_grant_dbid;
  wire [            ENTRIES-1:0] ent_early;
  wire                           lookup_valid;
  wire                           lookup_take;

  // Headers of the CompData sent to a requester
  reg  [                  127:0] direct_hdr;
  reg  [                  127:0] held_hdr;

  // Entry numbers widened to their port fields, of which the upper bits are zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [             IndexW+6:0] mark_tag_wide;
  /* verilator lint_on UNUSEDSIGNAL */

  // Request intake and activation
  mcb_in_proxy_accept #(
      .ENTRIES    (ENTRIES),
      .RETRY_PASS (RetryPass),
      .FILTER_SETS(FILTER_SETS)
  ) u_accept (
      .clk             (clk),
      .rst_n           (rst_n),
      .lrx_req_valid   (lrx_req_valid),
      .lrx_req_ready   (lrx_req_ready),
      .lrx_req_hdr     (lrx_req_hdr),
      .lrx_req_link    (lrx_req_link),
      .link_write_ready(link_write_ready),
      .s0_new          (s0_new),
      .s0_candidate    (s0_candidate),
      .s0_op           (s0_op),
      .s0_op_good      (s0_op_good),
      .s0_read         (s0_read),
      .s0_line         (s0_line),
      .s0_txnid        (s0_txnid),
      .entry_available (entry_available),
      .entry_index     (entry_index),
      .entry_free_count(entry_free_count),
      .entry_push      (free_valid && free_advance),
      .entry_push_index(free_index),
      .prx_sq_addr     (prx_sq_addr),
      .retry_request   (retry_request),
      .retry_load      (retry_load),
      .retry_load_index(retry_load_index),
      .retry_valid     (retry_valid),
      .ent_line        (ent_line),
      .ent_link        (ent_link),
      .ent_op          (ent_op),
      .ent_victim_line (ent_victim_line),
      .ent_valid       (ent_valid_q),
      .ent_active      (ent_active_q),
      .ent_taken       (ent_taken_q),
      .ent_victim_busy (ent_backinv_q | ent_victim_wb_q),
      .flt_victim_valid(victim_backinv_valid),
      .flt_victim_line (flt_rsp_victim_addr[47:6]),
      .grant_hold      (s1_grant_hold),
      .grant_available (grant_available),
      .se_sq_hit       (se_sq_hit),
      .take_valid      (se_wb_take_valid),
      .take_index      (take_entry),
      .req_out_free    (req_out_free),
      .flt_answer      (flt_answer),
      .flt_answer_index(flt_entry),
      .flt_check_valid (flt_check_valid),
      .flt_check_set   (flt_check_set),
      .flt_check_tag   (flt_check_tag[IndexW-1:0]),
      .prx_victim_block(prx_victim_block),
      .veto_retry      (veto_retry),
      .first_answer    (first_answer),
      .alloc_refused   (alloc_refused),
      .alloc_served    (alloc_served),
      .set_wake        (set_wake),
      .s1_index_q      (s1_index_q),
      .s1_line_q       (s1_line_q),
      .s1_link_q       (s1_link_q),
      .s1_op_q         (s1_op_q),
      .s1_read         (s1_read),
      .s1_activate     (s1_activate),
      .s1_direct       (s1_direct),
      .s1_grant_wait   (s1_grant_wait)
  );

  assign req_out_free  = !prx_req_out_valid || prx_req_out_ready;

  // Allocation answers that close and open a set
  assign alloc_answer  = flt_answer && (ent_fop[2*flt_entry+:2] == FltAlloc);
  assign alloc_refused = alloc_answer && (flt_rsp_status == FltRetry);
  assign alloc_served  = alloc_answer && (flt_rsp_status != FltRetry);

  // Entry fields
  mcb_in_proxy_fields #(
      .ENTRIES      (ENTRIES),
      .GRANT_ENTRIES(GRANT_ENTRIES),
      .PRESENCE_W   (PRESENCE_W)
  ) u_fields (
      .clk            (clk),
      .new_valid      (s0_new),
      .new_index      (entry_index),
      .new_line       (s0_line),
      .new_link       (lrx_req_link),
      .new_op         (s0_op[2:0]),
      .new_txnid      (s0_txnid),
      .activate_valid (s1_activate),
      .activate_index (s1_index_q),
      .activate_read  (s1_read),
      .activate_grant (grant_index),
      .victim_valid   (victim_new_valid),
      .victim_index   (flt_entry),
      .victim_line    (flt_rsp_victim_addr[47:6]),
      .victim_pres    (flt_rsp_victim_presence),
      .done_valid     (se_local_done_valid),
      .done_line      (se_local_done_addr[47:6]),
      .done_clear     (se_local_done_clear),
      .home_valid     (home_dat_take && home_dat_ok),
      .home_direct    (home_dat_direct),
      .home_index     (home_dat_entry),
      .home_dbid      (prx_dat_in_dbid),
      .home_state     (home_dat_state),
      .decide_valid   (decide_valid),
      .decide_index   (decide_index),
      .remote_valid   (remote_grant),
      .remote_index   (done_entry),
      .ent_line       (ent_line),
      .ent_link       (ent_link),
      .ent_op         (ent_op),
      .ent_txnid      (ent_txnid),
      .ent_grant      (ent_grant),
      .ent_dbid       (ent_dbid),
      .ent_state      (ent_home_state),
      .ent_victim_line(ent_victim_line),
      .ent_victim_pres(ent_victim_pres),
      .ent_fop        (ent_fop)
  );

  // Entry state
  mcb_in_proxy_state #(
      .ENTRIES   (ENTRIES),
      .PRESENCE_W(PRESENCE_W)
  ) u_state (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .s0_new                 (s0_new),
      .entry_index            (entry_index),
      .s0_op_good             (s0_op_good),
      .s1_activate            (s1_activate),
      .s1_direct              (s1_present),
      .s1_read                (s1_read),
      .s1_index               (s1_index_q),
      .retry_load             (retry_load),
      .retry_load_index       (retry_load_index),
      .set_wake               (set_wake),
      .req_load               (req_load),
      .req_load_index         (req_load_index),
      .req_fire_wd            (req_fire_wd),
      .req_fire_index         (req_fire_index),
      .req_offer              (req_offer),
      .req_offer_index        (req_offer_index),
      .req_recheck            (req_recheck),
      .req_pick_entry         (req_pick_entry),
      .offer_clear            (offer_clear),
      .flt_load               (flt_load),
      .flt_load_index         (flt_load_index),
      .se_load                (se_load),
      .se_load_index          (se_load_index),
      .rsp_take               (rsp_take),
      .rsp_take_index         (rsp_take_index),
      .ack_load               (ack_load),
      .ack_load_index         (ack_load_index),
      .ack_sent_valid         (fab_ack_sent_valid),
      .ack_sent_index         (fab_ack_sent_entry[IndexW-1:0]),
      .wd_sent_valid          (fab_wd_sent_valid),
      .wd_sent_index          (fab_wd_sent_entry[IndexW-1:0]),
      .wd_take                (wd_take),
      .held_take              (held_take),
      .flt_rsp_valid          (flt_rsp_valid),
      .flt_rsp_tag            (flt_rsp_tag),
      .flt_rsp_status         (flt_rsp_status),
      .flt_rsp_presence       (flt_rsp_presence),
      .flt_rsp_victim_presence(flt_rsp_victim_presence),
      .se_done_valid          (se_done_valid),
      .se_done_entry          (se_done_entry),
      .se_done_data_valid     (se_done_data_valid),
      .se_wb_take_valid       (se_wb_take_valid),
      .se_wb_take_entry       (se_wb_take_entry),
      .prx_rsp_in_valid       (rsp_in_take),
      .prx_rsp_in_opcode      (prx_rsp_in_opcode),
      .prx_rsp_in_txnid       (prx_rsp_in_txnid),
      .prx_dat_in_valid       (prx_dat_in_valid),
      .prx_dat_in_ready       (prx_dat_in_ready),
      .prx_dat_in_opcode      (prx_dat_in_opcode),
      .prx_dat_in_txnid       (prx_dat_in_txnid),
      .prx_dat_in_state       (prx_dat_in_state),
      .prx_dat_in_dirty       (prx_dat_in_dirty),
      .prx_dat_in_err         (prx_dat_in_err),
      .direct_ready           (direct_ready),
      .held_write_ready       (held_write_ready),
      .grant_free_valid       (prx_grant_free_valid),
      .grant_free_addr        (prx_grant_free_addr),
      .grant_retire           (grant_retire),
      .busy_end_valid         (prx_busy_end_valid),
      .busy_end_addr          (prx_busy_end_addr),
      .wb_done_valid          (prx_wb_done_valid),
      .wb_done_addr           (prx_wb_done_addr),
      .s1_grant_wait          (s1_grant_wait),
      .line_read_err          (line_read_err),
      .line_read              (line_read),
      .se_local_done_valid    (se_local_done_valid),
      .se_local_done_addr     (se_local_done_addr),
      .alloc_issue            (flt_req_valid && flt_req_ready),
      .alloc_issue_index      (flt_req_tag[IndexW-1:0]),
      .first_answer           (first_answer),
      .veto_retry             (veto_retry),
      .flt_req_tag            (flt_req_tag),
      .flt_req_mark           (flt_req_mark),
      .flt_req_unmark         (flt_req_unmark),
      .remote_start           (remote_start),
      .remote_home_alloc      (remote_home_alloc),
      .remote_present         (remote_present),
      .remote_home_done       (remote_home_done),
      .remote_grant           (remote_grant),
      .remote_comp            (remote_comp),
      .ent_line               (ent_line),
      .ent_link               (ent_link),
      .ent_op                 (ent_op),
      .ent_fop                (ent_fop),
      .ent_valid_q            (ent_valid_q),
      .ent_active_q           (ent_active_q),
      .ent_taken_q            (ent_taken_q),
      .ent_backinv_q          (ent_backinv_q),
      .ent_victim_wb_q        (ent_victim_wb_q),
      .ent_decided_q          (ent_decided_q),
      .ent_alloc_done_q       (ent_alloc_done_q),
      .ent_granted_q          (ent_granted_q),
      .ent_reserved_q         (ent_reserved_q),
      .ent_released_q         (ent_released_q),
      .ent_err_q              (ent_err_q),
      .ent_presented_q        (ent_presented_q),
      .ent_checked_q          (ent_checked_q),
      .ent_takeable           (ent_takeable),
      .ent_read               (ent_read),
      .ent_wb                 (ent_wb),
      .retry_request          (retry_request),
      .req_flag_q             (req_flag_q),
      .flt_flag_q             (flt_flag_q),
      .se_flag_q              (se_flag_q),
      .rsp_flag_q             (rsp_flag_q),
      .ack_flag_q             (ack_flag_q),
      .flt_entry              (flt_entry),
      .flt_answer             (flt_answer),
      .victim_new_valid       (victim_new_valid),
      .victim_backinv_valid   (victim_backinv_valid),
      .done_entry             (done_entry),
      .done_expected          (done_expected),
      .victim_write           (victim_write),
      .home_rsp_entry         (home_rsp_entry),
      .home_rsp_own_ok        (home_rsp_own_ok),
      .home_rsp_victim_ok     (home_rsp_victim_ok),
      .home_dat_entry         (home_dat_entry),
      .home_dat_ok            (home_dat_ok),
      .home_dat_direct        (home_dat_direct),
      .home_dat_held          (home_dat_held),
      .home_dat_take          (home_dat_take),
      .home_dat_dirty_shared  (home_dat_dirty_shared),
      .home_dat_state         (home_dat_state),
      .take_entry             (take_entry),
      .take_ok                (take_ok),
      .decide_valid           (decide_valid),
      .decide_index           (decide_index),
      .mark_valid             (mark_valid),
      .mark_index             (mark_index),
      .held_valid             (held_valid),
      .held_index             (held_index),
      .free_valid             (free_valid),
      .free_index             (free_index),
      .free_advance           (free_advance),
      .wd_valid               (wd_valid),
      .wd_index               (wd_index)
  );

  // Hold a local-home Comp behind a back-invalidation end, so that victim ends come one a cycle
  assign prx_rsp_in_ready = !done_expected;
  assign rsp_in_take = prx_rsp_in_valid && prx_rsp_in_ready;
  assign lrx_ack_ready = 1'b1;
  assign ack_take = lrx_ack_valid;

  // Entry line read for the free and the error report
  assign line_read_index = line_read_err ? line_read_err_index : free_index;
  assign line_read = ent_line[LineW*line_read_index+:LineW];

  // Grant writes: 0 at a direct CompData, 1 at a deferred decision, 2 at a remote-phase grant
  assign grant_write_valid = {remote_grant, decide_valid, home_dat_take && home_dat_direct};
  assign grant_write_index = {
    ent_grant[GrantW*done_entry+:GrantW],
    ent_grant[GrantW*decide_index+:GrantW],
    ent_grant[GrantW*home_dat_entry+:GrantW]
  };

  // Grant table
  mcb_in_proxy_grant #(
      .GRANT_ENTRIES(GRANT_ENTRIES),
      .WRITES       (3)
  ) u_grant (
      .clk          (clk),
      .rst_n        (rst_n),
      .reserve      (s1_activate && s1_read),
      .reserve_line (s1_line_q),
      .reserve_link (s1_link_q),
      .available    (grant_available),
      .reserve_index(grant_index),
      .write_valid  (grant_write_valid),
      .write_index  (grant_write_index),
      .ack_valid    (ack_take),
      .ack_txnid    (lrx_ack_hdr[MCB_HDR_TXNID_LSB+:MCB_TXNID_W]),
      .ack_unknown  (ack_unknown),
      .ack_retire   (grant_retire),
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

  // Output stages towards the local home, the filter, the snoop engine and the links
  mcb_in_proxy_issue #(
      .PRESENCE_W(PRESENCE_W),
      .ENTRIES   (ENTRIES)
  ) u_issue (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg_socket_id        (cfg_socket_id),
      .link_down            (link_down),
      .ent_line             (ent_line),
      .ent_victim_line      (ent_victim_line),
      .ent_link             (ent_link),
      .ent_op               (ent_op),
      .ent_txnid            (ent_txnid),
      .ent_dbid             (ent_dbid),
      .ent_state            (ent_state),
      .ent_fop              (ent_fop),
      .ent_victim_pres      (ent_victim_pres),
      .ent_wb               (ent_wb),
      .ent_taken            (ent_taken_q),
      .ent_checked          (ent_checked_q),
      .ent_read             (ent_read),
      .ent_grant_dbid       (ent_grant_dbid),
      .ent_remote           (ent_remote),
      .ent_remote_kind      (ent_remote_kind),
      .ent_remote_targets   (ent_remote_targets),
      .ent_remote_fwd_socket(ent_remote_fwd_socket),
      .ent_remote_clear     (ent_remote_clear),
      .offer_line           (offer_line),
      .offer_lookup_hit     (offer_lookup_hit),
      .victim_answer        (victim_backinv_valid),
      .req_request          (req_flag_q),
      .flt_request          (flt_flag_q),
      .se_request           (se_flag_q),
      .rsp_request          (rsp_flag_q),
      .ack_request          (ack_flag_q),
      .lookup_valid         (lookup_valid),
      .lookup_index         (entry_index),
      .lookup_line          (s0_line),
      .lookup_take          (lookup_take),
      .direct_valid         (direct_valid),
      .direct_index         (direct_index),
      .direct_line          (direct_line),
      .direct_op            (direct_op),
      .req_load             (req_load),
      .req_load_index       (req_load_index),
      .req_fire_wd          (req_fire_wd),
      .req_fire_index       (req_fire_index),
      .req_offer            (req_offer),
      .req_offer_index      (req_offer_index),
      .req_recheck          (req_recheck),
      .req_pick_entry       (req_pick_entry),
      .offer_clear          (offer_clear),
      .die_req_out_taken    (die_req_out_taken),
      .flt_load             (flt_load),
      .flt_load_index       (flt_load_index),
      .se_load              (se_load),
      .se_load_index        (se_load_index),
      .rsp_take             (rsp_take),
      .rsp_take_index       (rsp_take_index),
      .ack_load             (ack_load),
      .ack_load_index       (ack_load_index),
      .prx_req_out_valid    (prx_req_out_valid),
      .prx_req_out_ready    (prx_req_out_ready),
      .prx_req_out_opcode   (prx_req_out_opcode),
      .prx_req_out_addr     (prx_req_out_addr),
      .prx_req_out_txnid    (prx_req_out_txnid),
      .prx_rsp_out_valid    (prx_rsp_out_valid),
      .prx_rsp_out_ready    (prx_rsp_out_ready),
      .prx_rsp_out_opcode   (prx_rsp_out_opcode),
      .prx_rsp_out_txnid    (prx_rsp_out_txnid),
      .prx_rsp_out_dbid     (prx_rsp_out_dbid),
      .prx_rsp_out_state    (prx_rsp_out_state),
      .prx_rsp_out_err      (prx_rsp_out_err),
      .prx_rsp_out_entry    (prx_rsp_out_entry),
      .flt_req_valid        (flt_req_valid),
      .flt_req_ready        (flt_req_ready),
      .flt_req_op           (flt_req_op),
      .flt_req_addr         (flt_req_addr),
      .flt_req_tag          (flt_req_tag),
      .flt_req_set_mask     (flt_req_set_mask),
      .flt_req_clear_mask   (flt_req_clear_mask),
      .flt_req_u_write      (flt_req_u_write),
      .flt_req_u_value      (flt_req_u_value),
      .se_req_valid         (se_req_valid),
      .se_req_ready         (se_req_ready),
      .se_req_kind          (se_req_kind),
      .se_req_addr          (se_req_addr),
      .se_req_targets       (se_req_targets),
      .se_req_fwd_link      (se_req_fwd_link),
      .se_req_fwd_txnid     (se_req_fwd_txnid),
      .se_req_entry         (se_req_entry),
      .ltx_rsp_valid        (ltx_rsp_valid),
      .ltx_rsp_ready        (ltx_rsp_ready),
      .ltx_rsp_hdr          (ltx_rsp_hdr),
      .ltx_rsp_link         (ltx_rsp_link)
  );

  // Busy-mark frees
  assign mark_tag_wide  = {7'd0, mark_index};
  assign flt_free_valid = mark_valid;
  assign flt_free_tag   = {1'b0, mark_tag_wide[6:0]};

  // CompData headers, sent at once or read back from the held line
  always @(*) begin
    direct_hdr = response_hdr(
      MCB_LOP_COMP_DATA,
      prx_dat_in_err,
      home_dat_state,
      ent_txnid[10*home_dat_entry+:10],
      grant_dbid(
        ent_grant[GrantW*home_dat_entry+:GrantW])
    );
    held_hdr = response_hdr(
      MCB_LOP_COMP_DATA,
      ent_err_q[held_index],
      ent_state[2*held_index+:2],
      ent_txnid[10*held_index+:10],
      grant_dbid(
        ent_grant[GrantW*held_index+:GrantW])
    );
  end

  // Grant indices as dbids, for the Comp of a forwarded line
  genvar g;
  generate
    for (g = 0; g < ENTRIES; g = g + 1) begin : g_grant_dbid
      assign ent_grant_dbid[10*g+:10] = grant_dbid(ent_grant[GrantW*g+:GrantW]);
    end
  endgenerate

  // Remote phase (4S). In 2S no other socket is present, so every read goes to the local home
  // at activation, in parallel with its ALLOC. In 4S a new read looks its line up at accept.
  assign remote_alloc = flt_answer && (ent_fop[2*flt_entry+:2] == FltAlloc) &&
      ent_read[flt_entry] && (flt_rsp_status != FltRetry) && !victim_backinv_valid;
  generate
    if (PRESENCE_W > 1) begin : g_remote
      // Present a read with no other holder in the cycle of its deciding answer when the output
      // is free, instead of through the request pick
      wire lookup_answer;
      assign lookup_valid = s0_new && s0_read;
      assign lookup_answer = flt_rsp_valid && flt_rsp_tag[7];
      assign s1_present = 1'b0;
      assign remote_present = remote_home_alloc && req_out_free;
      assign direct_valid = remote_present;
      assign direct_index = flt_entry;
      assign direct_line = ent_line[LineW*flt_entry+:LineW];
      assign direct_op = ent_op[3*flt_entry+:3];
      mcb_in_proxy_remote #(
          .ENTRIES   (ENTRIES),
          .PRESENCE_W(PRESENCE_W)
      ) u_remote (
          .clk             (clk),
          .rst_n           (rst_n),
          .lookup_start    (lookup_take),
          .activate_valid  (s1_activate),
          .activate_index  (s1_index_q),
          .lookup_answer   (lookup_answer),
          .alloc_valid     (remote_alloc),
          .alloc_index     (flt_entry),
          .alloc_op        (ent_op[3*flt_entry+:3]),
          .alloc_link      (ent_link[2*flt_entry+:2]),
          .alloc_presence  (flt_rsp_presence),
          .alloc_u         (flt_rsp_u),
          .done_valid      (se_done_valid),
          .done_index      (done_entry),
          .done_fwd_sent   (se_done_fwd_sent),
          .done_fwd_socket (se_done_fwd_socket),
          .done_dirty      (se_done_dirty),
          .done_data_valid (se_done_data_valid),
          .backinv_end     (done_expected),
          .backinv_read    (ent_read[done_entry]),
          .new_valid       (s0_new),
          .new_index       (entry_index),
          .ent_line        (ent_line),
          .local_done_valid(se_local_done_valid),
          .local_done_line (se_local_done_addr[47:6]),
          .local_done_clear(se_local_done_clear),
          .home_state      (ent_home_state),
          .start_valid     (remote_start),
          .home_alloc      (remote_home_alloc),
          .home_done       (remote_home_done),
          .end_valid       (remote_end),
          .grant_valid     (remote_grant),
          .grant_comp      (remote_comp),
          .grant_data      (remote_data),
          .ent_remote_q    (ent_remote),
          .ent_kind_q      (ent_remote_kind),
          .ent_targets_q   (ent_remote_targets),
          .ent_clear_q     (ent_remote_clear),
          .ent_data_q      (ent_remote_data),
          .ent_fwd_socket_q(ent_remote_fwd_socket),
          .ent_early_q     (ent_early),
          .ent_state       (ent_state)
      );
    end else begin : g_no_remote
      assign s1_present            = s1_direct;
      assign remote_present        = 1'b0;
      assign direct_valid          = s1_direct;
      assign direct_index          = s1_index_q;
      assign direct_line           = s1_line_q;
      assign direct_op             = s1_op_q;
      assign remote_start          = 1'b0;
      assign remote_home_alloc     = 1'b0;
      assign remote_home_done      = 1'b0;
      assign remote_end            = 1'b0;
      assign remote_grant          = 1'b0;
      assign remote_comp           = 1'b0;
      assign remote_data           = 1'b0;
      assign ent_remote            = {ENTRIES{1'b0}};
      assign ent_remote_kind       = {ENTRIES * 2{1'b0}};
      assign ent_remote_targets    = {ENTRIES * PRESENCE_W{1'b0}};
      assign ent_remote_clear      = {ENTRIES * PRESENCE_W{1'b0}};
      assign ent_remote_data       = {ENTRIES{1'b0}};
      assign ent_remote_fwd_socket = {ENTRIES * 2{1'b0}};
      assign ent_early             = {ENTRIES{1'b0}};
      assign lookup_valid          = 1'b0;
      assign ent_state             = ent_home_state;
    end
  endgenerate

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
      .victim_write_valid(victim_write || remote_data),
      .victim_write_index(done_entry),
      .victim_write_data (se_done_data),
      .direct_valid      (prx_dat_in_valid && home_dat_direct),
      .direct_hdr        (direct_hdr),
      .direct_data       (prx_dat_in_data),
      .direct_link       (ent_link[2*home_dat_entry+:2]),
      .direct_ready      (direct_ready),
      .held_write_valid  (prx_dat_in_valid && home_dat_held),
      .held_write_index  (home_dat_entry),
      .held_write_data   (prx_dat_in_data),
      .held_write_ready  (held_write_ready),
      .held_read_valid   (held_valid),
      .held_read_index   (held_index),
      .held_read_hdr     (held_hdr),
      .held_read_link    (ent_link[2*held_index+:2]),
      .held_read_bank    (ent_remote_data[held_index]),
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

  // Keep a requester present through a local snoop's I answer only until its grant is decided.
  // The local home orders any later snoop after that grant, so the answer must then clear it.
  assign ent_home_read = ent_valid_q & ent_active_q & ent_read & ~ent_decided_q;

  // A decided grant whose RELEASE the filter has not answered yet holds local snoops of its line,
  // because the RELEASE writes U and the presence that a remote phase cleared. In 2S only a
  // reserved way ends with a RELEASE.
  assign ent_write_wait = ent_valid_q & ent_read & ent_decided_q & ~ent_released_q &
      ((UseU != 0) ? {ENTRIES{1'b1}} : ent_reserved_q);

  // Announce each answered RELEASE of a grant with its line
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prx_release_valid <= 1'b0;
      prx_release_addr  <= 48'd0;
    end else begin
      prx_release_valid <= flt_answer && (ent_fop[2*flt_entry+:2] == FltRelease) &&
          ent_write_wait[flt_entry];
      if (flt_answer) begin
        prx_release_addr <= {ent_line[LineW*flt_entry+:LineW], 6'd0};
      end
    end
  end

  // Snoop lookup. A victim that no socket holds needs no back-invalidation, so local snoops do
  // not wait on it.
  mcb_in_proxy_cam #(
      .ENTRIES      (ENTRIES),
      .GRANT_ENTRIES(GRANT_ENTRIES),
      .PRESENCE_W   (PRESENCE_W)
  ) u_cam (
      .clk                (clk),
      .rst_n              (rst_n),
      .se_cam_valid       (se_cam_valid),
      .se_cam_addr        (se_cam_addr),
      .ent_line           (ent_line),
      .ent_link           (ent_link),
      .ent_victim_line    (ent_victim_line),
      .ent_home           (ent_home_read),
      .ent_wb_wait        (ent_takeable),
      .ent_wb_home        (ent_valid_q & ent_presented_q & ent_wb),
      .ent_victim_busy    (ent_backinv_q),
      .ent_victim_wb      (ent_victim_wb_q),
      .ent_write_wait     (ent_write_wait),
      .ent_write_clear    (ent_remote_clear),
      .victim_new_valid   (victim_new_valid && (flt_rsp_victim_presence != {PRESENCE_W{1'b0}})),
      .victim_new_line    (flt_rsp_victim_addr[47:6]),
      .grant_valid        (grant_valid),
      .grant_line         (grant_line),
      .grant_link         (grant_link),
      .offer_line         (offer_line),
      .offer_lookup_hit   (offer_lookup_hit),
      .prx_cam_busy       (prx_cam_busy),
      .prx_cam_home       (prx_cam_home),
      .prx_cam_wb         (prx_cam_wb),
      .prx_cam_wb_entry   (prx_cam_wb_entry),
      .prx_cam_wb_home    (prx_cam_wb_home),
      .prx_cam_write      (prx_cam_write),
      .prx_cam_write_clear(prx_cam_write_clear),
      .prx_cam_grant      (prx_cam_grant)
  );

  // Errors, REQ credits and WriteBack completions
  mcb_in_proxy_report #(
      .NUM_LINKS(NUM_LINKS),
      .ENTRIES  (ENTRIES)
  ) u_report (
      .clk                  (clk),
      .rst_n                (rst_n),
      .lrx_ack_valid        (ack_take),
      .ack_unknown          (ack_unknown),
      .ack_txnid            (lrx_ack_hdr[MCB_HDR_TXNID_LSB+:MCB_TXNID_W]),
      .lrx_ack_link         (lrx_ack_link),
      .s0_new               (s0_new),
      .s0_op_good           (s0_op_good),
      .s0_line              (s0_line),
      .s0_txnid             (s0_txnid),
      .lrx_req_link         (lrx_req_link),
      .home_dat_take        (home_dat_take),
      .home_dat_ok          (home_dat_ok),
      .home_dat_dirty_shared(home_dat_dirty_shared),
      .home_dat_entry       (home_dat_entry),
      .prx_dat_in_txnid     (prx_dat_in_txnid),
      .prx_rsp_in_valid     (rsp_in_take),
      .prx_rsp_in_txnid     (prx_rsp_in_txnid),
      .home_rsp_own_ok      (home_rsp_own_ok),
      .home_rsp_victim_ok   (home_rsp_victim_ok),
      .home_rsp_entry       (home_rsp_entry),
      .se_done_valid        (se_done_valid && !remote_end),
      .done_expected        (done_expected),
      .se_done_entry        (se_done_entry),
      .se_wb_take_valid     (se_wb_take_valid),
      .take_ok              (take_ok),
      .se_wb_take_entry     (se_wb_take_entry),
      .done_entry           (done_entry),
      .free_done            (free_valid && free_advance),
      .free_index           (free_index),
      .line_read_err        (line_read_err),
      .line_read_err_index  (line_read_err_index),
      .line_read            (line_read),
      .ent_link             (ent_link),
      .ent_victim_line      (ent_victim_line),
      .ent_wb               (ent_wb),
      .ent_active           (ent_active_q),
      .req_credit_free      (req_credit_free),
      .prx_wb_done_valid    (prx_wb_done_valid),
      .prx_wb_done_addr     (prx_wb_done_addr),
      .prx_busy_end_valid   (prx_busy_end_valid),
      .prx_busy_end_addr    (prx_busy_end_addr),
      .err_valid            (err_valid),
      .err_kind             (err_kind),
      .err_addr             (err_addr),
      .err_id               (err_id),
      .err_link             (err_link)
  );

  // Inputs this build does not use: the remote-phase answers (4S). The entry counts, the retry
  // handshake and the entry flags listed here are read by the checker. A proxy of fewer than 128
  // entries reads only the low bits of the entry fields.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = &{
    1'b0,
    flt_rsp_victim_addr[5:0],
    flt_check_tag,
    fab_ack_sent_entry,
    fab_wd_sent_entry,
    lrx_ack_hdr,
    prx_rsp_in_dbid,
    prx_rsp_in_state,
    prx_rsp_in_err,
    flt_rsp_u,
    flt_rsp_victim_u,
    se_done_fwd_sent,
    se_done_fwd_socket,
    se_done_dirty,
    entry_available,
    entry_free_count,
    s0_candidate,
    retry_valid,
    ent_alloc_done_q,
    ent_granted_q,
    remote_alloc,
    s1_direct,
    s1_op_q,
    s0_read,
    lookup_take,
    ent_early
  };
  /* verilator lint_on UNUSEDSIGNAL */

  // Shared proxy functions
  `include "mcb_in_proxy_hdr.vh"

endmodule
