// Snoop engine

module mcb_snoop_engine #(
    parameter integer NUM_LINKS  = 1,
    parameter integer PRESENCE_W = NUM_LINKS,
    parameter integer ENTRIES    = 64,
    parameter integer RESERVED   = 8,
    parameter integer TAKE_DEPTH = 4
) (
    input wire clk,
    input wire rst_n,

    // Configuration and link state
    input wire [          1:0] cfg_socket_id,
    input wire [NUM_LINKS-1:0] link_down,

    // Local-home snoops from the fabric port
    input  wire        se_snp_in_valid,
    output wire        se_snp_in_ready,
    output wire        se_snp_hold,
    input  wire [ 1:0] se_snp_in_opcode,
    // Line offset bits are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [47:0] se_snp_in_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ 9:0] se_snp_in_txnid,

    // Filter-miss SnpResp to the local home
    output wire       se_miss_valid,
    output wire [9:0] se_miss_txnid,
    input  wire       fab_miss_room,
    input  wire       fab_rsp_pause,

    // SnpResp to the local home
    output wire       se_rsp_out_valid,
    input  wire       se_rsp_out_ready,
    output wire [1:0] se_rsp_out_opcode,
    output wire [9:0] se_rsp_out_txnid,
    output wire [9:0] se_rsp_out_dbid,
    output wire [1:0] se_rsp_out_state,
    output wire       se_rsp_out_err,

    // SnpRespData to the local home
    output wire         se_dat_out_valid,
    input  wire         se_dat_out_ready,
    output wire [  1:0] se_dat_out_opcode,
    output wire [  9:0] se_dat_out_txnid,
    output wire [  9:0] se_dat_out_dbid,
    output wire [  1:0] se_dat_out_state,
    output wire         se_dat_out_dirty,
    output wire         se_dat_out_err,
    output wire [511:0] se_dat_out_data,

    // Filter lookup
    output wire                  se_lk_valid,
    output wire [          47:0] se_lk_addr,
    input  wire                  flt_lk_pause,
    input  wire                  flt_lk_hit,
    input  wire [PRESENCE_W-1:0] flt_lk_presence,
    input  wire                  flt_lk_u,
    input  wire                  flt_lk_victim,

    // Filter update
    output wire                  se_up_valid,
    input  wire                  se_up_ready,
    output wire [          47:0] se_up_addr,
    output wire [PRESENCE_W-1:0] se_up_clear_mask,
    output wire [PRESENCE_W-1:0] se_up_set_mask,
    output wire                  se_up_u_write,
    output wire                  se_up_u_value,

    // Remote phases and back-invalidations from the proxy
    input  wire                  se_req_valid,
    output wire                  se_req_ready,
    input  wire [           1:0] se_req_kind,
    // Line offset bits are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [          47:0] se_req_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [PRESENCE_W-1:0] se_req_targets,
    input  wire [           1:0] se_req_fwd_link,
    input  wire [           9:0] se_req_fwd_txnid,
    input  wire [           6:0] se_req_entry,

    // Completion to the proxy
    output wire         se_done_valid,
    output wire [  6:0] se_done_entry,
    output wire         se_done_fwd_sent,
    output wire [  1:0] se_done_fwd_socket,
    output wire         se_done_dirty,
    output wire         se_done_data_valid,
    output wire [511:0] se_done_data,

    // Proxy lookup
    output wire                    se_cam_valid,
    output wire [            47:0] se_cam_addr,
    input  wire                    prx_cam_busy,
    input  wire [  PRESENCE_W-1:0] prx_cam_home,
    input  wire [  PRESENCE_W-1:0] prx_cam_wb,
    input  wire [PRESENCE_W*7-1:0] prx_cam_wb_entry,
    input  wire [  PRESENCE_W-1:0] prx_cam_grant,
    input  wire                    prx_cam_wb_home,
    input  wire                    prx_cam_write,
    input  wire [  PRESENCE_W-1:0] prx_cam_write_clear,

    // Unpresented WriteBack taken by a local snoop
    output wire         se_wb_take_valid,
    output wire [  6:0] se_wb_take_entry,
    input  wire         prx_wb_data_valid,
    input  wire [511:0] prx_wb_data,

    // Snoop-table check for a proxy request about to become active
    // Line offset bits are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [47:0] prx_sq_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire        se_sq_hit,

    // Grant release and WriteBack completion broadcasts
    input wire        prx_grant_free_valid,
    // Any held snoop of the line retries, whatever the link
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [47:0] prx_grant_free_addr,
    input wire [ 1:0] prx_grant_free_link,
    input wire [47:0] prx_wb_done_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire        prx_wb_done_valid,

    // End of a back-invalidation on a line, and a grant's filter write answered
    input wire        prx_busy_end_valid,
    input wire        prx_release_valid,
    // Line offset bits are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [47:0] prx_busy_end_addr,
    input wire [47:0] prx_release_addr,
    /* verilator lint_on UNUSEDSIGNAL */

    // Local-home snoop leaving the table, with the presence it cleared
    output reg                  se_local_done_valid,
    output reg [          47:0] se_local_done_addr,
    output reg [PRESENCE_W-1:0] se_local_done_clear,

    // Snoops to the links
    output wire         ltx_snp_valid,
    input  wire         ltx_snp_ready,
    output wire [127:0] ltx_snp_hdr,
    output wire [  1:0] ltx_snp_link,

    // Snoop answers from the links
    input  wire         lrx_rsp_valid,
    output wire         lrx_rsp_ready,
    // Only the answer fields of the header are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [127:0] lrx_rsp_hdr,
    input  wire [127:0] lrx_dat_hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [  1:0] lrx_rsp_link,
    input  wire         lrx_dat_valid,
    output wire         lrx_dat_ready,
    input  wire [511:0] lrx_dat_data,
    input  wire [  1:0] lrx_dat_link,

    // Error reports, three slots
    output wire [  2:0] err_valid,
    output wire [ 11:0] err_kind,
    output wire [143:0] err_addr,
    output wire [ 29:0] err_id,
    output wire [  5:0] err_link
);

  // Shared include files define more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "mcb_defs.vh"
  `include "mcb_flit.vh"
  `include "mcb_csr_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PW = PRESENCE_W;
  localparam integer IdxW = $clog2(ENTRIES);
  localparam integer LineW = MCB_LINE_ADDR_W;
  localparam integer OffsetW = MCB_LINE_OFFSET_W;
  localparam integer CountW = $clog2(ENTRIES) + 1;
  localparam integer TakePtrW = $clog2(TAKE_DEPTH);
  localparam integer TakeCountW = $clog2(TAKE_DEPTH) + 1;
  localparam integer LocalMaxInt = ENTRIES - RESERVED;
  localparam [CountW-1:0] LocalMax = LocalMaxInt[CountW-1:0];
  localparam [TakeCountW-1:0] TakeFull = TAKE_DEPTH[TakeCountW-1:0];

  // Entry states
  localparam [3:0] StFree = 4'd0;
  localparam [3:0] StHold = 4'd2;
  localparam [3:0] StTake = 4'd3;
  localparam [3:0] StOut = 4'd4;
  localparam [3:0] StAnsRsp = 4'd7;
  localparam [3:0] StDone = 4'd9;
  localparam [3:0] StRetire = 4'd11;

  // Hold reasons
  localparam [2:0] HoldBusy = 3'd0;
  localparam [2:0] HoldEntry = 3'd1;
  localparam [2:0] HoldGrant = 3'd2;
  localparam [2:0] HoldWb = 3'd3;
  localparam [2:0] HoldTake = 3'd4;
  localparam [2:0] HoldWrite = 3'd5;

  // Proxy request kinds
  localparam [1:0] KindBackInv = 2'd0;
  localparam [1:0] KindUniqueFwd = 2'd3;

  function [ENTRIES-1:0] entry_bit;
    input [IdxW-1:0] idx;
    begin
      entry_bit = {{(ENTRIES - 1) {1'b0}}, 1'b1} << idx;
    end
  endfunction

  // Table fields
  wire    [    ENTRIES*4-1:0] ent_state;
  wire    [      ENTRIES-1:0] ent_local;
  wire    [ENTRIES*LineW-1:0] ent_line;
  wire    [   ENTRIES*10-1:0] ent_txnid;
  wire    [    ENTRIES*2-1:0] ent_op;
  wire    [   ENTRIES*PW-1:0] ent_targets;
  wire    [   ENTRIES*PW-1:0] ent_send_left;
  wire    [   ENTRIES*PW-1:0] ent_pending;
  wire    [   ENTRIES*PW-1:0] ent_kept;
  wire    [      ENTRIES-1:0] ent_data;
  wire    [      ENTRIES-1:0] ent_dirty;
  wire    [      ENTRIES-1:0] ent_any_dirty;
  wire    [   ENTRIES*PW-1:0] ent_fwd_from;
  wire    [   ENTRIES*PW-1:0] ent_home;
  wire    [    ENTRIES*2-1:0] ent_fwd_link;
  wire    [   ENTRIES*10-1:0] ent_fwd_txnid;
  wire    [      ENTRIES-1:0] ent_wake;
  wire    [      ENTRIES-1:0] ent_ordered;
  wire    [      ENTRIES-1:0] ent_err;

  // Candidate vectors of the engines
  reg     [      ENTRIES-1:0] free_vec;
  reg     [      ENTRIES-1:0] retry_vec;
  reg     [      ENTRIES-1:0] retire_vec;
  reg     [      ENTRIES-1:0] proxy_live_vec;
  reg     [      ENTRIES-1:0] local_live_vec;
  reg     [      ENTRIES-1:0] local_block_vec;
  integer                     i;

  always @* begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      free_vec[i] = (ent_state[i*4+:4] == StFree);
      retry_vec[i] = (ent_state[i*4+:4] == StHold) && ent_wake[i];
      retire_vec[i] = (ent_state[i*4+:4] == StRetire);
      proxy_live_vec[i] = !ent_local[i] && (ent_state[i*4+:4] != StFree);
      local_live_vec[i] = ent_local[i] && (ent_state[i*4+:4] != StFree);
      local_block_vec[i] = local_live_vec[i] && ((ent_state[i*4+:4] != StHold) || ent_ordered[i]);
    end
  end

  // Engine picks
  wire free_pick_valid;
  wire [IdxW-1:0] free_pick_idx;
  wire retry_pick_valid;
  wire [IdxW-1:0] retry_pick_idx;
  wire retry_load;
  wire [IdxW-1:0] retry_load_idx;
  reg [LineW-1:0] retry_line_q;
  wire retire_pick_valid;
  wire [IdxW-1:0] retire_pick_idx;

  // Link-down state. A lost socket counts as answered I, or as forwarded when it was sent a
  // forwarding snoop, so snoops leave it out and no hold waits for it. A new loss wakes every
  // snoop held for a CompAck, which may be the lost one's.
  reg [PW-1:0] down_q;
  wire down_rise = (link_down & ~down_q) != {PW{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      down_q <= {PW{1'b0}};
    end else begin
      down_q <= link_down;
    end
  end

  // Stage 1: new snoop, proxy request or retry
  reg snp_ready_q;
  reg pause_q;
  reg retry_turn_q;
  reg [CountW-1:0] local_count_q;

  wire local_fire = se_snp_in_valid && se_snp_in_ready;
  wire proxy_fire = se_req_valid && se_req_ready;
  // A retry waiting behind an allocation has the next cycle to itself. A retry that looks the
  // filter up is held back in the cycle after a lookup pause, when no lookup may start.
  wire retry_local = ent_local[retry_pick_idx];
  wire retry_remote = !retry_local && (ent_op[retry_pick_idx*2+:2] != KindBackInv);
  wire retry_fwd = !retry_local && (ent_op[retry_pick_idx*2+:2] == KindUniqueFwd);
  wire retry_fire = retry_pick_valid && !local_fire && !proxy_fire &&
      !(pause_q && (retry_local || retry_remote));
  wire alloc_fire = local_fire || proxy_fire;

  // A remote phase looks the filter up too, so no proxy request starts in a pause
  assign se_snp_in_ready = snp_ready_q && free_pick_valid;
  assign se_req_ready = free_pick_valid && !local_fire && !retry_turn_q && !pause_q;

  wire [IdxW-1:0] s1_idx = alloc_fire ? free_pick_idx : retry_pick_idx;
  wire s1_valid = alloc_fire || retry_fire;
  wire s1_local = local_fire || (retry_fire && retry_local);
  wire [LineW-1:0] s1_line = local_fire ? se_snp_in_addr[MCB_ADDR_W-1:OffsetW] :
      proxy_fire ? se_req_addr[MCB_ADDR_W-1:OffsetW] : retry_line_q;
  wire s1_bi = proxy_fire ? (se_req_kind == KindBackInv) :
      (!retry_local && (ent_op[retry_pick_idx*2+:2] == KindBackInv));
  wire s1_fwd = proxy_fire ? (se_req_kind == KindUniqueFwd) : (retry_fire && retry_fwd);
  wire s1_remote = proxy_fire ? (se_req_kind != KindBackInv) : (retry_fire && retry_remote);

  // Lookups start in the cycle of the handshake. A remote phase reads presence and U again,
  // because a local snoop may have cleared them and left the table since the proxy read them.
  assign se_lk_valid  = s1_valid && (s1_local || s1_remote);
  assign se_lk_addr   = {s1_line, {OffsetW{1'b0}}};
  assign se_cam_valid = s1_valid;
  assign se_cam_addr  = {s1_line, {OffsetW{1'b0}}};

  // Wake-up events, registered
  reg grant_free_valid_q;
  reg [LineW-1:0] grant_free_line_q;
  reg wb_done_valid_q;
  reg [LineW-1:0] wb_done_line_q;
  reg busy_end_valid_q;
  reg [LineW-1:0] busy_end_line_q;
  reg release_valid_q;
  reg [LineW-1:0] release_line_q;

  function event_match;
    input [LineW-1:0] line;
    begin
      event_match = (grant_free_valid_q && (grant_free_line_q == line)) ||
          (wb_done_valid_q && (wb_done_line_q == line)) ||
          (busy_end_valid_q && (busy_end_line_q == line)) ||
          (release_valid_q && (release_line_q == line));
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_free_valid_q <= 1'b0;
      grant_free_line_q <= {LineW{1'b0}};
      wb_done_valid_q <= 1'b0;
      wb_done_line_q <= {LineW{1'b0}};
      busy_end_valid_q <= 1'b0;
      busy_end_line_q <= {LineW{1'b0}};
      release_valid_q <= 1'b0;
      release_line_q <= {LineW{1'b0}};
    end else begin
      grant_free_valid_q <= prx_grant_free_valid;
      grant_free_line_q <= prx_grant_free_addr[MCB_ADDR_W-1:OffsetW];
      wb_done_valid_q <= prx_wb_done_valid;
      wb_done_line_q <= prx_wb_done_addr[MCB_ADDR_W-1:OffsetW];
      busy_end_valid_q <= prx_busy_end_valid;
      busy_end_line_q <= prx_busy_end_addr[MCB_ADDR_W-1:OffsetW];
      release_valid_q <= prx_release_valid;
      release_line_q <= prx_release_addr[MCB_ADDR_W-1:OffsetW];
    end
  end

  // Stage 2: own-table compare while the filter and proxy are read
  reg s2_valid_q;
  reg [IdxW-1:0] s2_idx_q;
  reg s2_local_q;
  reg s2_bi_q;
  reg [LineW-1:0] s2_line_q;
  reg s2_late_q;
  reg s2_fwd_q;

  // A local snoop waits for a proxy entry of its line. A back-invalidation waits for every local
  // snoop of its line except those held by the line-busy hold, which arrived after the victim
  // was reserved and wait for the back-invalidation.
  reg [ENTRIES-1:0] own_vec_s2;
  always @* begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      own_vec_s2[i] = (ent_line[i*LineW+:LineW] == s2_line_q) &&
          (s2_local_q ? proxy_live_vec[i] : local_block_vec[i]);
    end
    own_vec_s2 = own_vec_s2 & ~entry_bit(s2_idx_q);
  end

  wire s1_own_s2 = s1_valid && (s1_line == s2_line_q) && (s1_local != s2_local_q);

  reg [IdxW-1:0] own_idx_s2;
  always @* begin
    own_idx_s2 = {IdxW{1'b0}};
    for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
      if (own_vec_s2[i]) begin
        own_idx_s2 = i[IdxW-1:0];
      end
    end
    if (s1_own_s2) begin
      own_idx_s2 = s1_idx;
    end
  end

  // Stage 3: decision on the filter and proxy results
  reg s3_valid_q;
  reg [IdxW-1:0] s3_idx_q;
  reg s3_local_q;
  reg s3_bi_q;
  reg [LineW-1:0] s3_line_q;
  reg s3_late_q;
  reg s3_own_hit_q;
  reg [IdxW-1:0] s3_own_idx_q;
  reg s3_ordered_q;
  reg s3_fwd_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
      s2_idx_q <= {IdxW{1'b0}};
      s2_local_q <= 1'b0;
      s2_bi_q <= 1'b0;
      s2_line_q <= {LineW{1'b0}};
      s2_late_q <= 1'b0;
      s2_fwd_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s3_idx_q <= {IdxW{1'b0}};
      s3_local_q <= 1'b0;
      s3_bi_q <= 1'b0;
      s3_line_q <= {LineW{1'b0}};
      s3_late_q <= 1'b0;
      s3_own_hit_q <= 1'b0;
      s3_own_idx_q <= {IdxW{1'b0}};
      s3_ordered_q <= 1'b0;
      s3_fwd_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid;
      s2_idx_q <= s1_idx;
      s2_local_q <= s1_local;
      s2_bi_q <= s1_bi;
      s2_line_q <= s1_line;
      s2_late_q <= event_match(s1_line);
      s2_fwd_q <= s1_valid && s1_fwd;
      s3_valid_q <= s2_valid_q;
      s3_idx_q <= s2_idx_q;
      s3_local_q <= s2_local_q;
      s3_bi_q <= s2_bi_q;
      s3_line_q <= s2_line_q;
      s3_late_q <= s2_late_q || event_match(s2_line_q);
      s3_own_hit_q <= (|own_vec_s2) || s1_own_s2;
      s3_own_idx_q <= own_idx_s2;
      s3_ordered_q <= s2_local_q && ent_ordered[s2_idx_q];
      s3_fwd_q <= s2_valid_q && s2_fwd_q;
    end
  end

  reg [TakeCountW-1:0] take_count_q;

  wire [PW-1:0] targets_s3 = ent_targets[s3_idx_q*PW+:PW];

  // Busy in the proxy, or the victim that the filter answers in this cycle
  wire busy_s3 = prx_cam_busy || flt_lk_victim;

  // A snoop that passed its holds before the victim was reserved keeps its targets, because the
  // victim's presence has moved from the filter to the back-invalidation, which waits for it
  wire keep_s3 = s3_ordered_q && busy_s3;
  wire [PW-1:0] presence_s3 = keep_s3 ? targets_s3 : flt_lk_hit ? flt_lk_presence : {PW{1'b0}};
  // Take the WriteBack whose sender is still present. The transaction that gave that sender the
  // line left every other sender in I, and a lookup that passes its holds no longer shows them,
  // so the lowest link only breaks a tie that cannot occur.
  wire [PW-1:0] wb_present_s3 = prx_cam_wb & presence_s3;
  wire [PW-1:0] wb_bit_s3 = wb_present_s3 & (~wb_present_s3 + {{(PW - 1) {1'b0}}, 1'b1});
  wire take_room_s3 = (take_count_q != TakeFull);

  // Local-home snoop outcomes, holds first
  wire local_s3 = s3_valid_q && s3_local_q;
  // A remote phase (4S) on the line holds the snoop like a back-invalidation, until its entry
  // leaves the table
  wire remote_own_s3 = s3_own_hit_q && (ent_op[s3_own_idx_q*2+:2] != KindBackInv);
  wire hold_busy_s3 = (busy_s3 || remote_own_s3) && !s3_ordered_q;
  // A grant's RELEASE still to land would rewrite U and presence after this snoop read them. The
  // snoop waits in order with the presence that the RELEASE leaves, so a back-invalidation of
  // the line chosen after the RELEASE still waits for it.
  wire hold_write_s3 = !hold_busy_s3 && prx_cam_write;
  wire hold_wb_s3 = !hold_busy_s3 && !prx_cam_write && prx_cam_wb_home;
  wire pass_s3 = !hold_busy_s3 && !prx_cam_write && !prx_cam_wb_home;
  wire miss_s3 = pass_s3 && (presence_s3 == {PW{1'b0}});
  wire take_match_s3 = (wb_present_s3 != {PW{1'b0}});
  // A WriteBack is taken only once no other present socket owes a CompAck for the line
  wire grant_other_s3 = (prx_cam_grant & presence_s3 & ~wb_bit_s3 & ~down_q) != {PW{1'b0}};
  wire take_s3 = pass_s3 && !miss_s3 && take_match_s3 && !grant_other_s3 && take_room_s3;
  wire take_full_s3 = pass_s3 && !miss_s3 && take_match_s3 && !grant_other_s3 && !take_room_s3;
  wire grant_local_s3 = pass_s3 && !miss_s3 && (take_match_s3 ? grant_other_s3 :
      ((prx_cam_grant & presence_s3 & ~down_q) != {PW{1'b0}}));

  // A local snoop of a line that a lost socket may hold is answered with err
  wire lost_s3 = (presence_s3 & down_q) != {PW{1'b0}};

  // The fast answer leaves straight from this stage when the fabric port has room for it
  wire fast_s3 = local_s3 && miss_s3 && fab_miss_room;

  // Proxy request outcomes
  wire bi_wait_s3 = s3_bi_q && s3_own_hit_q;
  // A remote phase (4S) waits for the passed local snoops of its line like a back-invalidation
  wire remote_wait_s3 = !s3_bi_q && s3_own_hit_q;
  wire proxy_wait_s3 = bi_wait_s3 || remote_wait_s3;
  // The same holds when the filter no longer shows U for the line
  wire unforward_s3 = remote_wait_s3 || (s3_fwd_q && !flt_lk_u);
  // A remote phase snoops only the sockets still present, so one that a local snoop left in I
  // is not asked again and cannot hand over writeback-buffer data the local home already has
  wire [PW-1:0] proxy_targets_s3 = s3_bi_q ? targets_s3 : (targets_s3 & presence_s3);
  wire grant_proxy_s3 = !proxy_wait_s3 &&
      ((prx_cam_grant & proxy_targets_s3 & ~down_q) != {PW{1'b0}});

  reg [3:0] dec_state;
  reg [2:0] dec_hold_kind;
  reg [PW-1:0] dec_targets;
  reg dec_set_targets;
  always @* begin
    dec_state = StOut;
    dec_hold_kind = HoldBusy;
    dec_targets = s3_local_q ? presence_s3 : proxy_targets_s3;
    dec_set_targets = s3_local_q || !s3_bi_q;
    if (s3_local_q) begin
      if (hold_busy_s3) begin
        dec_state = StHold;
        dec_hold_kind = s3_own_hit_q ? HoldEntry : HoldBusy;
      end else if (hold_write_s3) begin
        dec_state = StHold;
        dec_hold_kind = HoldWrite;
        dec_targets = presence_s3 & ~prx_cam_write_clear;
      end else if (hold_wb_s3) begin
        dec_state = StHold;
        dec_hold_kind = HoldWb;
      end else if (miss_s3) begin
        dec_state = fab_miss_room ? StRetire : StAnsRsp;
      end else if (take_s3) begin
        dec_state   = StTake;
        dec_targets = wb_bit_s3;
      end else if (take_full_s3) begin
        dec_state = StHold;
        dec_hold_kind = HoldTake;
      end else if (grant_local_s3) begin
        dec_state = StHold;
        dec_hold_kind = HoldGrant;
      end
    end else begin
      if (proxy_wait_s3) begin
        dec_state = StHold;
        dec_hold_kind = HoldEntry;
      end else if (grant_proxy_s3) begin
        dec_state = StHold;
        dec_hold_kind = HoldGrant;
      end else if (proxy_targets_s3 == {PW{1'b0}}) begin
        dec_state = StDone;
      end
    end
  end

  wire dec_hold = (dec_state == StHold);
  // Catch the events that came while the lookup was in flight. A take queue slot that frees
  // in the decision cycle is missed by the count, so it wakes the held snoop too.
  wire take_pop;
  wire late_s3 = s3_late_q || event_match(s3_line_q);
  wire take_free_s3 = (dec_hold_kind == HoldTake) && take_pop;
  wire grant_down_s3 = (dec_hold_kind == HoldGrant) && down_rise;
  wire dec_wake = dec_hold && (late_s3 || take_free_s3 || grant_down_s3);

  // WriteBack take towards the proxy
  reg take_out_valid_q;
  reg [6:0] take_out_entry_q;
  wire [6:0] take_entry_s3;

  mcb_onehot_mux #(
      .N    (PW),
      .WIDTH(7)
  ) u_take_entry (
      .select  (wb_bit_s3),
      .in_data (prx_cam_wb_entry),
      .out_data(take_entry_s3)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_out_valid_q <= 1'b0;
      take_out_entry_q <= 7'd0;
    end else begin
      take_out_valid_q <= local_s3 && take_s3;
      take_out_entry_q <= take_entry_s3;
    end
  end

  assign se_wb_take_valid = take_out_valid_q;
  assign se_wb_take_entry = take_out_entry_q;

  // Entries waiting for their taken data, in order
  reg [TAKE_DEPTH*IdxW-1:0] take_fifo_q;
  reg [TakePtrW-1:0] take_head_q;
  reg [TakePtrW-1:0] take_tail_q;
  wire take_push = local_s3 && take_s3;
  assign take_pop = prx_wb_data_valid && (take_count_q != {TakeCountW{1'b0}});
  wire [IdxW-1:0] take_head_idx = take_fifo_q[take_head_q*IdxW+:IdxW];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_head_q  <= {TakePtrW{1'b0}};
      take_tail_q  <= {TakePtrW{1'b0}};
      take_count_q <= {TakeCountW{1'b0}};
    end else begin
      if (take_push) begin
        take_tail_q <= take_tail_q + 1'b1;
      end
      if (take_pop) begin
        take_head_q <= take_head_q + 1'b1;
      end
      take_count_q <= take_count_q + {{(TakeCountW - 1) {1'b0}}, take_push} -
          {{(TakeCountW - 1) {1'b0}}, take_pop};
    end
  end

  always @(posedge clk) begin
    if (take_push) begin
      take_fifo_q[take_tail_q*IdxW+:IdxW] <= s3_idx_q;
    end
  end

  // Admission and the snoop-table check. The fabric port asks for a lookup-free cycle, like a
  // filter pause, when a filter-miss answer keeps another die RSP source waiting.
  wire lookup_pause = flt_lk_pause || fab_rsp_pause;
  assign se_snp_hold = lookup_pause;
  wire block_local_next = (se_req_valid && local_fire) || (retry_pick_valid && alloc_fire);
  wire [CountW-1:0] local_count_next = local_count_q + {{(CountW - 1) {1'b0}}, local_fire} -
      {{(CountW - 1) {1'b0}}, retire_pick_valid};

  reg sq_hit_q;
  reg [ENTRIES-1:0] sq_vec;
  always @* begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      sq_vec[i] = local_live_vec[i] &&
          (ent_line[i*LineW+:LineW] == prx_sq_addr[MCB_ADDR_W-1:OffsetW]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_ready_q   <= 1'b0;
      pause_q       <= 1'b0;
      retry_turn_q  <= 1'b0;
      local_count_q <= {CountW{1'b0}};
      sq_hit_q      <= 1'b0;
    end else begin
      snp_ready_q <= (local_count_next < LocalMax) && !block_local_next && !lookup_pause;
      pause_q <= lookup_pause;
      retry_turn_q <= retry_pick_valid && alloc_fire;
      local_count_q <= local_count_next;
      sq_hit_q <= (|sq_vec) ||
          (local_fire && (se_snp_in_addr[MCB_ADDR_W-1:OffsetW] == prx_sq_addr[MCB_ADDR_W-1:OffsetW]));
    end
  end

  assign se_sq_hit = sq_hit_q;

  // Presence that the leaving local snoop cleared in the filter
  wire [LineW-1:0] retire_line = ent_line[retire_pick_idx*LineW+:LineW];
  wire [PW-1:0] retire_clear = ent_targets[retire_pick_idx*PW+:PW] &
      ~ent_kept[retire_pick_idx*PW+:PW] & ~ent_home[retire_pick_idx*PW+:PW];

  // Retire local snoops one a cycle, announcing each line and its cleared presence as it leaves
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      se_local_done_valid <= 1'b0;
      se_local_done_addr  <= 48'd0;
      se_local_done_clear <= {PW{1'b0}};
    end else begin
      se_local_done_valid <= retire_pick_valid;
      if (retire_pick_valid) begin
        se_local_done_addr  <= {retire_line, {OffsetW{1'b0}}};
        se_local_done_clear <= retire_clear;
      end
    end
  end

  // Answer path
  wire            snd_load;
  wire [IdxW-1:0] send_pick_idx;
  wire [  PW-1:0] snd_bit;
  wire            ans_rsp_valid;
  wire [IdxW-1:0] rsp_idx;
  wire [  PW-1:0] rsp_bit;
  wire            ans_dat_valid;
  wire [IdxW-1:0] dat_idx;
  wire [  PW-1:0] dat_bit;
  wire            dat_dirty;
  wire            dat_write;
  wire            upd_load;
  wire [IdxW-1:0] upd_pick_idx;
  wire            upd_done;
  wire [IdxW-1:0] up_idx_q;
  wire            rsp_load;
  wire [IdxW-1:0] rsp_pick_idx;
  wire            fin_load;
  wire [IdxW-1:0] fin_pick_idx;
  wire            free_rsp_valid;
  wire [IdxW-1:0] r_idx_q;
  wire            dat_out_fire;
  wire [IdxW-1:0] d_idx_q;
  wire [IdxW-1:0] fb_idx_q;

  // Taken data with no take waiting is a protocol error
  wire            take_bad = prx_wb_data_valid && (take_count_q == {TakeCountW{1'b0}});

  mcb_snoop_engine_answer #(
      .NUM_LINKS(PW),
      .ENTRIES  (ENTRIES)
  ) u_answer (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_socket_id     (cfg_socket_id),
      .ent_state         (ent_state),
      .ent_local         (ent_local),
      .ent_line          (ent_line),
      .ent_txnid         (ent_txnid),
      .ent_op            (ent_op),
      .ent_targets       (ent_targets),
      .ent_send_left     (ent_send_left),
      .ent_pending       (ent_pending),
      .ent_kept          (ent_kept),
      .ent_data          (ent_data),
      .ent_dirty         (ent_dirty),
      .ent_any_dirty     (ent_any_dirty),
      .ent_fwd_from      (ent_fwd_from),
      .ent_home          (ent_home),
      .ent_fwd_link      (ent_fwd_link),
      .ent_fwd_txnid     (ent_fwd_txnid),
      .ent_err           (ent_err),
      .down_q            (down_q),
      .fast_valid        (fast_s3),
      .fast_idx          (s3_idx_q),
      .take_pop          (take_pop),
      .take_head_idx     (take_head_idx),
      .take_bad          (take_bad),
      .prx_wb_data_valid (prx_wb_data_valid),
      .prx_wb_data       (prx_wb_data),
      .snd_load          (snd_load),
      .send_pick_idx     (send_pick_idx),
      .snd_bit           (snd_bit),
      .ans_rsp_valid     (ans_rsp_valid),
      .rsp_idx           (rsp_idx),
      .rsp_bit           (rsp_bit),
      .ans_dat_valid     (ans_dat_valid),
      .dat_idx           (dat_idx),
      .dat_bit           (dat_bit),
      .dat_dirty         (dat_dirty),
      .dat_write         (dat_write),
      .upd_load          (upd_load),
      .upd_pick_idx      (upd_pick_idx),
      .upd_done          (upd_done),
      .up_idx_q          (up_idx_q),
      .rsp_load          (rsp_load),
      .rsp_pick_idx      (rsp_pick_idx),
      .fin_load          (fin_load),
      .fin_pick_idx      (fin_pick_idx),
      .free_rsp_valid    (free_rsp_valid),
      .r_idx_q           (r_idx_q),
      .dat_out_fire      (dat_out_fire),
      .d_idx_q           (d_idx_q),
      .fb_idx_q          (fb_idx_q),
      .ltx_snp_valid     (ltx_snp_valid),
      .ltx_snp_ready     (ltx_snp_ready),
      .ltx_snp_hdr       (ltx_snp_hdr),
      .ltx_snp_link      (ltx_snp_link),
      .lrx_rsp_valid     (lrx_rsp_valid),
      .lrx_rsp_ready     (lrx_rsp_ready),
      .lrx_rsp_hdr       (lrx_rsp_hdr),
      .lrx_dat_hdr       (lrx_dat_hdr),
      .lrx_rsp_link      (lrx_rsp_link),
      .lrx_dat_valid     (lrx_dat_valid),
      .lrx_dat_ready     (lrx_dat_ready),
      .lrx_dat_data      (lrx_dat_data),
      .lrx_dat_link      (lrx_dat_link),
      .se_up_valid       (se_up_valid),
      .se_up_ready       (se_up_ready),
      .se_up_addr        (se_up_addr),
      .se_up_clear_mask  (se_up_clear_mask),
      .se_up_set_mask    (se_up_set_mask),
      .se_up_u_write     (se_up_u_write),
      .se_up_u_value     (se_up_u_value),
      .se_miss_valid     (se_miss_valid),
      .se_miss_txnid     (se_miss_txnid),
      .se_rsp_out_valid  (se_rsp_out_valid),
      .se_rsp_out_ready  (se_rsp_out_ready),
      .se_rsp_out_opcode (se_rsp_out_opcode),
      .se_rsp_out_txnid  (se_rsp_out_txnid),
      .se_rsp_out_dbid   (se_rsp_out_dbid),
      .se_rsp_out_state  (se_rsp_out_state),
      .se_rsp_out_err    (se_rsp_out_err),
      .se_dat_out_valid  (se_dat_out_valid),
      .se_dat_out_ready  (se_dat_out_ready),
      .se_dat_out_opcode (se_dat_out_opcode),
      .se_dat_out_txnid  (se_dat_out_txnid),
      .se_dat_out_dbid   (se_dat_out_dbid),
      .se_dat_out_state  (se_dat_out_state),
      .se_dat_out_dirty  (se_dat_out_dirty),
      .se_dat_out_err    (se_dat_out_err),
      .se_dat_out_data   (se_dat_out_data),
      .se_done_valid     (se_done_valid),
      .se_done_entry     (se_done_entry),
      .se_done_fwd_sent  (se_done_fwd_sent),
      .se_done_fwd_socket(se_done_fwd_socket),
      .se_done_dirty     (se_done_dirty),
      .se_done_data_valid(se_done_data_valid),
      .se_done_data      (se_done_data),
      .err_valid         (err_valid),
      .err_kind          (err_kind),
      .err_addr          (err_addr),
      .err_id            (err_id),
      .err_link          (err_link)
  );

  // Table
  mcb_snoop_engine_table #(
      .NUM_LINKS(PW),
      .ENTRIES  (ENTRIES)
  ) u_table (
      .clk             (clk),
      .rst_n           (rst_n),
      .alloc_valid     (alloc_fire),
      .alloc_idx       (free_pick_idx),
      .alloc_local     (local_fire),
      .alloc_line      (s1_line),
      .alloc_txnid     (local_fire ? se_snp_in_txnid : {3'd0, se_req_entry}),
      .alloc_op        (local_fire ? se_snp_in_opcode : se_req_kind),
      .alloc_targets   (local_fire ? {PW{1'b0}} : se_req_targets),
      .alloc_fwd_link  (se_req_fwd_link),
      .alloc_fwd_txnid (se_req_fwd_txnid),
      .retry_valid     (retry_fire),
      .retry_idx       (retry_pick_idx),
      .dec_valid       (s3_valid_q),
      .dec_idx         (s3_idx_q),
      .dec_state       (dec_state),
      .dec_targets     (dec_targets),
      .dec_set_targets (dec_set_targets),
      .dec_hold_kind   (dec_hold_kind),
      .dec_wait_idx    (s3_own_idx_q),
      .dec_wake        (dec_wake),
      .dec_home        ((s3_local_q && !take_s3) ? prx_cam_home : {PW{1'b0}}),
      .dec_unforward   (!s3_local_q && unforward_s3),
      .dec_ordered     (s3_local_q && (pass_s3 || hold_write_s3)),
      .dec_err         (s3_local_q && lost_s3 && !dec_hold),
      .send_valid      (snd_load),
      .send_idx        (send_pick_idx),
      .send_bit        (snd_bit),
      .ans_rsp_valid   (ans_rsp_valid),
      .ans_rsp_idx     (rsp_idx),
      .ans_rsp_bit     (rsp_bit),
      .ans_rsp_kept    (lrx_rsp_hdr[MCB_HDR_STATE_LSB+:MCB_STATE_W] != MCB_STATE_I),
      .ans_rsp_dirty   (lrx_rsp_hdr[MCB_HDR_DIRTY_BIT]),
      .ans_rsp_fwd     (lrx_rsp_hdr[MCB_HDR_FWD_BIT]),
      .ans_dat_valid   (ans_dat_valid),
      .ans_dat_idx     (dat_idx),
      .ans_dat_bit     (dat_bit),
      .ans_dat_kept    (lrx_dat_hdr[MCB_HDR_STATE_LSB+:MCB_STATE_W] != MCB_STATE_I),
      .ans_dat_dirty   (dat_dirty),
      .ans_dat_write   (dat_write),
      .take_valid      (take_pop),
      .take_idx        (take_head_idx),
      .upd_load_valid  (upd_load),
      .upd_load_idx    (upd_pick_idx),
      .upd_done_valid  (upd_done),
      .upd_done_idx    (up_idx_q),
      .rsp_load_valid  (rsp_load),
      .rsp_load_idx    (rsp_pick_idx),
      .fin_load_valid  (fin_load),
      .fin_load_idx    (fin_pick_idx),
      .free_rsp_valid  (free_rsp_valid),
      .free_rsp_idx    (r_idx_q),
      .free_dat_valid  (dat_out_fire),
      .free_dat_idx    (d_idx_q),
      .free_done_valid (se_done_valid),
      .free_done_idx   (fb_idx_q),
      .retire_valid    (retire_pick_valid),
      .retire_idx      (retire_pick_idx),
      .retire_line     (retire_line),
      .retire_clear    (retire_clear),
      .done_valid      (se_local_done_valid),
      .done_line       (se_local_done_addr[MCB_ADDR_W-1:OffsetW]),
      .done_clear      (se_local_done_clear),
      .req_valid       (se_req_valid),
      .req_line        (se_req_addr[MCB_ADDR_W-1:OffsetW]),
      .busy_end_valid  (busy_end_valid_q),
      .busy_end_line   (busy_end_line_q),
      .take_free       (take_pop),
      .grant_free_valid(grant_free_valid_q),
      .grant_free_line (grant_free_line_q),
      .wb_done_valid   (wb_done_valid_q),
      .wb_done_line    (wb_done_line_q),
      .release_valid   (release_valid_q),
      .release_line    (release_line_q),
      .down_q          (down_q),
      .down_rise       (down_rise),
      .ent_state       (ent_state),
      .ent_local       (ent_local),
      .ent_line        (ent_line),
      .ent_txnid       (ent_txnid),
      .ent_op          (ent_op),
      .ent_targets     (ent_targets),
      .ent_send_left   (ent_send_left),
      .ent_pending     (ent_pending),
      .ent_kept        (ent_kept),
      .ent_data        (ent_data),
      .ent_dirty       (ent_dirty),
      .ent_any_dirty   (ent_any_dirty),
      .ent_fwd_from    (ent_fwd_from),
      .ent_home        (ent_home),
      .ent_fwd_link    (ent_fwd_link),
      .ent_fwd_txnid   (ent_fwd_txnid),
      .ent_wake        (ent_wake),
      .ent_ordered     (ent_ordered),
      .ent_err         (ent_err)
  );

  // Every pick is registered, so the load outputs are not needed
  /* verilator lint_off PINCONNECTEMPTY */
  mcb_rr_pick #(
      .N(ENTRIES)
  ) u_free_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .request   (free_vec),
      .take      (alloc_fire),
      .load      (),
      .load_index(),
      .pick_valid(free_pick_valid),
      .pick_index(free_pick_idx)
  );

  mcb_rr_pick #(
      .N(ENTRIES)
  ) u_retry_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .request   (retry_vec),
      .take      (retry_fire),
      .load      (retry_load),
      .load_index(retry_load_idx),
      .pick_valid(retry_pick_valid),
      .pick_index(retry_pick_idx)
  );

  // Register the held retry's line at its pick, off the lookup address path. A held entry stays
  // in its hold until the retry takes it, so its line cannot change before then.
  always @(posedge clk) begin
    if (retry_load) begin
      retry_line_q <= ent_line[retry_load_idx*LineW+:LineW];
    end
  end

  mcb_rr_pick #(
      .N(ENTRIES)
  ) u_retire_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .request   (retire_vec),
      .take      (retire_pick_valid),
      .load      (),
      .load_index(),
      .pick_valid(retire_pick_valid),
      .pick_index(retire_pick_idx)
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
