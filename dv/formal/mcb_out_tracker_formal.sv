// Outbound tracker, formal harness

module mcb_out_tracker_formal #(
    parameter integer NUM_LINKS    = 3,
    parameter integer ENTRIES      = 4,
    parameter integer RSNP_ENTRIES = 4,
    parameter integer WAIT_ENTRIES = 2,
    parameter integer WAIT_SLOTS   = 2
) (
    input wire clk,

    // Die request at the REQ input, with the fabric's decode of it
    input wire        die_valid,
    input wire [ 2:0] die_opcode,
    input wire [47:0] die_addr,
    input wire [ 9:0] die_txnid,
    input wire        die_remote,
    input wire [ 1:0] die_link,

    // Readiness of the decode-error path for a request not sent to the tracker
    input wire err_ready,

    // Every other input is left free
    input wire [          1:0] cfg_socket_id,
    input wire                 trk_req_given,
    input wire [NUM_LINKS-1:0] link_up,
    input wire [NUM_LINKS-1:0] link_down_set,
    input wire                 trk_rsp_in_valid,
    input wire [          1:0] trk_rsp_in_opcode,
    input wire [          9:0] trk_rsp_in_txnid,
    input wire [          9:0] trk_rsp_in_dbid,
    input wire                 trk_rsp_in_err,
    input wire [          1:0] trk_rsp_in_state,
    input wire                 trk_dat_in_valid,
    input wire [          1:0] trk_dat_in_opcode,
    input wire [          9:0] trk_dat_in_txnid,
    input wire [          9:0] trk_dat_in_dbid,
    input wire                 trk_dat_in_err,
    input wire [          1:0] trk_dat_in_state,
    input wire                 trk_dat_in_dirty,
    input wire [        511:0] trk_dat_in_data,
    input wire                 trk_rsp_out_ready,
    input wire                 trk_die_comp_valid,
    input wire [          9:0] trk_die_comp_dbid,
    input wire                 trk_dat_out_ready,
    input wire                 trk_snp_out_ready,
    input wire                 lrx_rsp_valid,
    input wire [        127:0] lrx_rsp_hdr,
    input wire [          1:0] lrx_rsp_link,
    input wire                 lrx_dat_valid,
    input wire [        127:0] lrx_dat_hdr,
    input wire [        511:0] lrx_dat_data,
    input wire [          1:0] lrx_dat_link,
    input wire                 lrx_snp_valid,
    input wire [        127:0] lrx_snp_hdr,
    input wire [          1:0] lrx_snp_link,
    input wire [NUM_LINKS-1:0] ltx_req_ready,
    input wire                 ltx_rsp_ready,
    input wire                 ltx_dat_ready
);

  `include "mcb_defs.vh"

  localparam integer LineW = MCB_LINE_ADDR_W;
  localparam integer OffsetW = MCB_LINE_OFFSET_W;

  // Reset for the first cycle only
  reg  started = 1'b0;
  wire rst_n = started;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  // Links go down and stay down, as only reset leaves DOWN
  reg [NUM_LINKS-1:0] link_down_q = {NUM_LINKS{1'b0}};

  always @(posedge clk) begin
    if (!started) begin
      link_down_q <= {NUM_LINKS{1'b0}};
    end else begin
      link_down_q <= link_down_q | link_down_set;
    end
  end

  // Die REQ skid of the fabric port
  // The decode travels with its request because the range table changes only while no request is
  // outstanding, so a request keeps its route and link for as long as it waits at the skid head.
  localparam integer LineLsb = 10 + 1 + 2;
  localparam integer ReqW = 3 + LineW + LineLsb;

  wire             req_valid_s1;
  wire             req_ready_s1;
  wire [ ReqW-1:0] req_data_s1;
  wire [ ReqW-1:0] req_data_s0;
  wire [      2:0] req_opcode_s1;
  wire [LineW-1:0] req_line_s1;
  wire [      9:0] req_txnid_s1;
  wire             req_remote_s1;
  wire [      1:0] req_link_s1;
  wire [LineW-1:0] req_next_line;

  /* verilator lint_off PINCONNECTEMPTY */
  mcb_skid #(
      .WIDTH(ReqW)
  ) u_req_in_skid (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (die_valid),
      .in_hold      (1'b0),
      .in_ready     (),
      .in_data      ({die_opcode, die_addr[47:OffsetW], die_txnid, die_remote, die_link}),
      .out_valid    (req_valid_s1),
      .out_ready    (req_ready_s1),
      .out_data     (req_data_s1),
      .out_next_data(req_data_s0)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign {req_opcode_s1, req_line_s1, req_txnid_s1, req_remote_s1, req_link_s1} = req_data_s1;
  assign req_next_line = req_data_s0[LineLsb+:LineW];

  // Route the head as the fabric port does, holding it while its link's share is used up
  wire [NUM_LINKS-1:0] trk_req_link_full;
  wire        req_link_full_s1 = |(trk_req_link_full & (1 << req_link_s1));
  wire        req_to_trk_s1 = (req_opcode_s1 <= MCB_DREQ_EVICT) && req_remote_s1;
  wire        trk_req_valid = req_valid_s1 && req_to_trk_s1 && !req_link_full_s1;
  wire        trk_req_ready;
  wire [ 2:0] trk_req_opcode = req_opcode_s1;
  wire [47:0] trk_req_addr = {req_line_s1, {OffsetW{1'b0}}};
  wire [ 9:0] trk_req_txnid = req_txnid_s1;
  wire [ 1:0] trk_req_link = req_link_s1;
  wire [47:0] trk_req_next_addr = {req_next_line, {OffsetW{1'b0}}};
  wire        trk_req_next_wb = (req_data_s0[LineLsb+LineW+:3] == MCB_DREQ_WRITE_BACK);
  wire        trk_take = trk_req_valid && trk_req_ready;

  assign req_ready_s1 = req_to_trk_s1 ? (trk_req_ready && !req_link_full_s1) : err_ready;

  // Decode a remote request to a link of the build
  always @* begin
    if (trk_req_valid) begin
      assume (trk_req_link < NUM_LINKS);
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  mcb_out_tracker #(
      .NUM_LINKS   (NUM_LINKS),
      .ENTRIES     (ENTRIES),
      .RSNP_ENTRIES(RSNP_ENTRIES),
      .WAIT_ENTRIES(WAIT_ENTRIES),
      .WAIT_SLOTS  (WAIT_SLOTS)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_socket_id     (cfg_socket_id),
      .link_up           (link_up),
      .link_down         (link_down_q),
      .trk_req_valid     (trk_req_valid),
      .trk_req_ready     (trk_req_ready),
      .trk_req_opcode    (trk_req_opcode),
      .trk_req_addr      (trk_req_addr),
      .trk_req_txnid     (trk_req_txnid),
      .trk_req_link      (trk_req_link),
      .trk_req_next_addr (trk_req_next_addr),
      .trk_req_next_wb   (trk_req_next_wb),
      .trk_req_given     (trk_req_given),
      .trk_give_valid    (),
      .trk_give_addr     (),
      .trk_req_link_full (trk_req_link_full),
      .trk_rsp_in_valid  (trk_rsp_in_valid),
      .trk_rsp_in_ready  (),
      .trk_rsp_in_opcode (trk_rsp_in_opcode),
      .trk_rsp_in_txnid  (trk_rsp_in_txnid),
      .trk_rsp_in_dbid   (trk_rsp_in_dbid),
      .trk_rsp_in_err    (trk_rsp_in_err),
      .trk_rsp_in_state  (trk_rsp_in_state),
      .trk_dat_in_valid  (trk_dat_in_valid),
      .trk_dat_in_ready  (),
      .trk_dat_in_opcode (trk_dat_in_opcode),
      .trk_dat_in_txnid  (trk_dat_in_txnid),
      .trk_dat_in_dbid   (trk_dat_in_dbid),
      .trk_dat_in_err    (trk_dat_in_err),
      .trk_dat_in_state  (trk_dat_in_state),
      .trk_dat_in_dirty  (trk_dat_in_dirty),
      .trk_dat_in_data   (trk_dat_in_data),
      .trk_rsp_out_valid (),
      .trk_rsp_out_ready (trk_rsp_out_ready),
      .trk_rsp_out_opcode(),
      .trk_rsp_out_txnid (),
      .trk_rsp_out_dbid  (),
      .trk_rsp_out_state (),
      .trk_rsp_out_err   (),
      .trk_die_comp_valid(trk_die_comp_valid),
      .trk_die_comp_dbid (trk_die_comp_dbid),
      .trk_dat_out_valid (),
      .trk_dat_out_ready (trk_dat_out_ready),
      .trk_dat_out_opcode(),
      .trk_dat_out_txnid (),
      .trk_dat_out_dbid  (),
      .trk_dat_out_state (),
      .trk_dat_out_dirty (),
      .trk_dat_out_err   (),
      .trk_dat_out_data  (),
      .trk_snp_out_valid (),
      .trk_snp_out_ready (trk_snp_out_ready),
      .trk_snp_out_opcode(),
      .trk_snp_out_addr  (),
      .trk_snp_out_txnid (),
      .lrx_rsp_valid     (lrx_rsp_valid),
      .lrx_rsp_ready     (),
      .lrx_rsp_hdr       (lrx_rsp_hdr),
      .lrx_rsp_link      (lrx_rsp_link),
      .lrx_dat_valid     (lrx_dat_valid),
      .lrx_dat_ready     (),
      .lrx_dat_hdr       (lrx_dat_hdr),
      .lrx_dat_data      (lrx_dat_data),
      .lrx_dat_link      (lrx_dat_link),
      .lrx_snp_valid     (lrx_snp_valid),
      .lrx_snp_ready     (),
      .lrx_snp_hdr       (lrx_snp_hdr),
      .lrx_snp_link      (lrx_snp_link),
      .ltx_req_valid     (),
      .ltx_req_ready     (ltx_req_ready),
      .ltx_req_hdr       (),
      .ltx_req_data      (),
      .ltx_rsp_valid     (),
      .ltx_rsp_ready     (ltx_rsp_ready),
      .ltx_rsp_hdr       (),
      .ltx_rsp_link      (),
      .ltx_dat_valid     (),
      .ltx_dat_ready     (ltx_dat_ready),
      .ltx_dat_hdr       (),
      .ltx_dat_data      (),
      .ltx_dat_link      (),
      .snp_credit_free   (),
      .err_valid         (),
      .err_kind          (),
      .err_addr          (),
      .err_id            (),
      .err_link          ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Entry table, read by name because the property is about the tracker's own state
  wire [      ENTRIES-1:0] ent_valid = u_dut.ent_valid_q;
  wire [ENTRIES*LineW-1:0] ent_line = u_dut.ent_line_q;

  // Same-line store, read by name for the same reason
  localparam integer EntryW = $clog2(ENTRIES);
  wire [          WAIT_SLOTS-1:0] slot_valid = u_dut.u_wait.slot_valid_q;
  wire [          WAIT_SLOTS-1:0] slot_live = u_dut.u_wait.slot_live_q;
  wire [   WAIT_SLOTS*EntryW-1:0] slot_entry = u_dut.u_wait.slot_entry_q;
  wire [    WAIT_SLOTS*LineW-1:0] slot_line = u_dut.u_wait.slot_line_q;
  wire [WAIT_SLOTS*WAIT_SLOTS-1:0] slot_older = u_dut.u_wait.slot_older_q;
  wire [WAIT_SLOTS*WAIT_SLOTS-1:0] slot_ahead = u_dut.u_wait.slot_ahead_q;
  wire                            release_valid = u_dut.u_wait.release_valid_q;
  wire [          WAIT_SLOTS-1:0] release_slot = u_dut.u_wait.release_slot_q;
  wire [               LineW-1:0] alloc_line = u_dut.req_line;

  // Find two live entries of one line, an allocation for a live line, and a line at the input or
  // in the store that the store's own state does not account for
  reg                             line_twice;
  reg                             alloc_tracked;
  reg                             head_missed;
  reg                             slot_off;
  reg                             order_off;
  reg                             follow_off;
  reg                             release_off;

  always @* begin : scan
    integer i;
    integer j;
    integer s;
    integer t;
    reg head_known;
    reg first;
    line_twice    = 1'b0;
    alloc_tracked = 1'b0;
    head_known    = 1'b0;
    for (i = 0; i < ENTRIES; i = i + 1) begin
      alloc_tracked = alloc_tracked || (ent_valid[i] && (ent_line[i*LineW+:LineW] == alloc_line));
      head_known = head_known || (ent_valid[i] && (ent_line[i*LineW+:LineW] == req_line_s1));
      for (j = i + 1; j < ENTRIES; j = j + 1) begin
        line_twice = line_twice || (ent_valid[i] && ent_valid[j] &&
            (ent_line[i*LineW+:LineW] == ent_line[j*LineW+:LineW]));
      end
    end
    slot_off = 1'b0;
    order_off = 1'b0;
    follow_off = 1'b0;
    release_off = 1'b0;
    for (s = 0; s < WAIT_SLOTS; s = s + 1) begin
      head_known = head_known || (slot_valid[s] && (slot_line[s*LineW+:LineW] == req_line_s1));
      first = 1'b1;
      for (t = 0; t < WAIT_SLOTS; t = t + 1) begin
        if ((s != t) && slot_valid[s] && slot_valid[t]) begin
          // Keep one arrival order, with the same-line marks following the lines
          order_off = order_off || (slot_older[s*WAIT_SLOTS+t] == slot_older[t*WAIT_SLOTS+s]);
          order_off = order_off || (slot_ahead[s*WAIT_SLOTS+t] != (slot_older[s*WAIT_SLOTS+t] &&
              (slot_line[s*LineW+:LineW] == slot_line[t*LineW+:LineW])));
          first = first && !slot_ahead[s*WAIT_SLOTS+t];
        end
      end
      for (i = 0; i < ENTRIES; i = i + 1) begin
        // A live entry of a slot's line is the one that the first slot of the line follows
        if (slot_valid[s] && first && ent_valid[i] &&
            (ent_line[i*LineW+:LineW] == slot_line[s*LineW+:LineW])) begin
          follow_off = follow_off || !slot_live[s] || (slot_entry[s*EntryW+:EntryW] != i[EntryW-1:0]);
        end
        if (slot_valid[s] && slot_live[s] && ent_valid[i] && (slot_entry[s*EntryW+:EntryW] == i[EntryW-1:0])) begin
          slot_off = slot_off || (ent_line[i*LineW+:LineW] != slot_line[s*LineW+:LineW]);
        end
      end
      // A held release is the first of its line and no longer follows an entry
      if (release_valid && release_slot[s]) begin
        release_off = release_off || !slot_valid[s] || !first || slot_live[s];
      end
    end
    release_off = release_off || (release_valid && ($countones(release_slot) != 1));
    head_missed = req_valid_s1 && head_known && !u_dut.u_wait.line_hit_q;
  end

  // Never two live entries for one line
  a_one_entry_per_line :
  assert property (@(posedge clk) !started || !line_twice);

  // The tracker allocates no entry for a live line
  a_alloc_line_untracked :
  assert property (@(posedge clk) !started || !u_dut.alloc_fire || !alloc_tracked);

  // A request at the input whose line is live or stored goes to the store
  a_head_line_seen :
  assert property (@(posedge clk) !started || !head_missed);

  // The store's order, marks and followed entries agree with the lines it holds
  a_store_order :
  assert property (@(posedge clk) !started || !order_off);
  a_store_follows_entry :
  assert property (@(posedge clk) !started || !follow_off);
  a_store_entry_line :
  assert property (@(posedge clk) !started || !slot_off);
  a_store_release :
  assert property (@(posedge clk) !started || !release_off);

  // Requests for a link that has not yet been UP or DOWN take no more than their share of
  // entries. The link state input is free, so a link that was UP is left out.
  reg [NUM_LINKS-1:0] link_opened_q = {NUM_LINKS{1'b0}};
  reg [NUM_LINKS-1:0] over_share;
  reg [NUM_LINKS-1:0] count_off;
  localparam integer WaitW = $clog2(WAIT_ENTRIES + 1);

  always @(posedge clk) begin
    if (!started) begin
      link_opened_q <= {NUM_LINKS{1'b0}};
    end else begin
      link_opened_q <= link_opened_q | link_up | link_down_q;
    end
  end

  always @* begin : share_scan
    integer l;
    integer e;
    integer held;
    integer count;
    for (l = 0; l < NUM_LINKS; l = l + 1) begin
      count = u_dut.u_wait.wait_count_q[l*WaitW+:WaitW];
      held = 0;
      for (e = 0; e < ENTRIES; e = e + 1) begin
        if (ent_valid[e] && (u_dut.ent_link_q[e*2+:2] == l[1:0])) begin
          held = held + 1;
        end
      end
      over_share[l] = !link_opened_q[l] && !link_up[l] && !link_down_q[l] &&
          (held > WAIT_ENTRIES);
      count_off[l] = (count > WAIT_ENTRIES) ||
          (trk_req_link_full[l] != (count == WAIT_ENTRIES)) ||
          (!link_opened_q[l] && !link_up[l] && !link_down_q[l] && (held > count));
    end
  end

  a_link_share :
  assert property (@(posedge clk) !started || (over_share == {NUM_LINKS{1'b0}}));

  // The count behind the limit covers every entry of a link not yet opened, which makes the
  // share property inductive
  a_link_count :
  assert property (@(posedge clk) !started || (count_off == {NUM_LINKS{1'b0}}));

  // The held free pick is not live, and a taken request gets it
  a_free_pick_fresh :
  assert property (@(posedge clk) !started || !u_dut.u_wait.free_valid || !ent_valid[u_dut.free_idx]);
  a_alloc_free :
  assert property (@(posedge clk) !started || !u_dut.alloc_fire || !ent_valid[u_dut.free_idx]);

  // Reach a full table, a request held for its live line, and a second entry for a line after the
  // first retired
  reg [LineW-1:0] first_line_q;
  reg             first_seen_q = 1'b0;
  reg             first_gone_q = 1'b0;

  always @(posedge clk) begin
    if (started && trk_take && !first_seen_q) begin
      first_seen_q <= 1'b1;
      first_line_q <= req_line_s1;
    end
    if (started && first_seen_q && !(|ent_valid)) begin
      first_gone_q <= 1'b1;
    end
  end

  c_full :
  cover property (@(posedge clk) started && (&ent_valid));
  c_line_stored :
  cover property (@(posedge clk) started && (&slot_valid) && trk_req_valid && !trk_req_ready &&
      u_dut.u_wait.line_hit_q);
  c_stored_enters :
  cover property (@(posedge clk) started && release_valid && u_dut.alloc_fire);
  c_link_share :
  cover property (@(posedge clk) started && (trk_req_link_full != {NUM_LINKS{1'b0}}));
  c_line_again :
  cover property (@(posedge clk) started && first_gone_q && trk_take &&
      (req_line_s1 == first_line_q));

endmodule
