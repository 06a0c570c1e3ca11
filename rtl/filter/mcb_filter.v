// Remote-sharer filter

module mcb_filter #(
    parameter integer SETS = 4096,
    parameter integer WAYS = 16,
    parameter integer PRESENCE_W = 1,
    parameter integer TAGS = 256
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    flt_req_valid,
    output wire                    flt_req_ready,
    input  wire [             1:0] flt_req_op,
    // Line offset bits are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [            47:0] flt_req_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [             7:0] flt_req_tag,
    input  wire [  PRESENCE_W-1:0] flt_req_set_mask,
    input  wire [  PRESENCE_W-1:0] flt_req_clear_mask,
    input  wire                    flt_req_u_write,
    input  wire                    flt_req_u_value,
    input  wire                    flt_req_mark,
    input  wire                    flt_req_unmark,
    output reg                     flt_rsp_valid,
    output reg  [             7:0] flt_rsp_tag,
    output reg  [             1:0] flt_rsp_status,
    output reg  [  PRESENCE_W-1:0] flt_rsp_presence,
    output reg                     flt_rsp_u,
    output reg  [            47:0] flt_rsp_victim_addr,
    output reg  [  PRESENCE_W-1:0] flt_rsp_victim_presence,
    output reg                     flt_rsp_victim_u,
    // ALLOC in the address stage, and the proxy's registered victim veto for it
    output wire                    flt_check_valid,
    output wire [$clog2(SETS)-1:0] flt_check_set,
    output wire [             7:0] flt_check_tag,
    input  wire                    prx_victim_block,
    input  wire                    flt_free_valid,
    input  wire [             7:0] flt_free_tag,
    input  wire                    se_lk_valid,
    // Line offset bits are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [            47:0] se_lk_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                    flt_lk_hit,
    output wire [  PRESENCE_W-1:0] flt_lk_presence,
    output wire                    flt_lk_u,
    output wire                    flt_lk_victim,
    output reg                     flt_lk_pause,
    input  wire                    se_up_valid,
    output wire                    se_up_ready,
    // Line offset bits are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [            47:0] se_up_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [  PRESENCE_W-1:0] se_up_clear_mask,
    input  wire [  PRESENCE_W-1:0] se_up_set_mask,
    input  wire                    se_up_u_write,
    input  wire                    se_up_u_value,
    input  wire                    drop_valid,
    input  wire [             1:0] drop_link
);

  // Shared include files define more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "mcb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Set layout
  localparam integer BankW = 2;
  localparam integer Banks = 1 << BankW;
  localparam integer SetW = $clog2(SETS);
  localparam integer RowW = SetW - BankW;
  localparam integer Rows = SETS >> BankW;
  localparam integer LineW = MCB_LINE_ADDR_W;
  localparam integer OffsetW = MCB_LINE_OFFSET_W;
  localparam integer TagW = LineW - SetW;
  localparam integer UseU = (PRESENCE_W > 1) ? 1 : 0;
  localparam integer PresenceLsb = 2;
  localparam integer UniqueBit = PresenceLsb + PRESENCE_W;
  localparam integer TagLsb = UniqueBit + UseU;
  localparam integer EntryW = TagLsb + TagW;
  localparam integer TreeW = WAYS - 1;
  localparam integer WordW = WAYS * EntryW + TreeW;

  // Write buffer and requesters. The buffer has one entry more than the three stages that can
  // push into it, so a single buffered write does not stall back-to-back issue.
  localparam integer WbDepth = 5;
  localparam integer WbCountW = $clog2(WbDepth) + 1;
  localparam integer Requesters = 3;
  localparam integer ReqProxy = 0;
  localparam integer ReqSnoop = 1;
  localparam integer ReqSweep = 2;

  // Snoop-engine updates that a proxy answer leaves out, in the address stage and at the port
  localparam integer HeldUpdates = 2;
  localparam integer HeldMaskW = HeldUpdates * PRESENCE_W;

  // Cycles with a lookup that a proxy request can wait before a lookup-free cycle
  localparam integer LookupWaitMax = 8;
  localparam integer LookupWaitW = $clog2(LookupWaitMax);
  localparam integer PauseCountIndex = LookupWaitMax - 2;
  localparam [LookupWaitW-1:0] PauseCount = PauseCountIndex[LookupWaitW-1:0];

  // RAM slices per bank, one copy of the bank controls each
  localparam integer RamSlices = 2;

  // Operations
  localparam [1:0] OpAlloc = 2'd0;
  localparam [1:0] OpUpdate = 2'd1;
  localparam [1:0] OpRelease = 2'd2;
  localparam [1:0] OpDrop = 2'd3;

  // Answers
  localparam [1:0] StatusHit = 2'd0;
  localparam [1:0] StatusVictim = 2'd2;

  localparam integer LastRowIndex = Rows - 1;
  localparam integer LastSetIndex = SETS - 1;
  localparam [RowW-1:0] LastRow = LastRowIndex[RowW-1:0];
  localparam [SetW-1:0] LastSet = LastSetIndex[SetW-1:0];

  // Table clear after reset
  reg                              init_q;
  reg  [                 RowW-1:0] init_row_q;

  // Link-down sweep
  reg  [           PRESENCE_W-1:0] dropped_q;
  reg  [           PRESENCE_W-1:0] drop_pending_q;
  reg                              sweep_active_q;
  reg  [           PRESENCE_W-1:0] sweep_mask_q;
  reg  [                 SetW-1:0] sweep_set_q;
  reg  [           PRESENCE_W-1:0] drop_new;
  wire                             sweep_start;

  // Requesters of the read-modify-write pipeline
  wire [                LineW-1:0] proxy_line = flt_req_addr[OffsetW+:LineW];
  wire [                LineW-1:0] snoop_line = se_up_addr[OffsetW+:LineW];
  wire [      Requesters*SetW-1:0] req_set;
  wire [      Requesters*TagW-1:0] req_tag;
  wire [         Requesters*2-1:0] req_op;
  wire [Requesters*PRESENCE_W-1:0] req_set_mask;
  wire [Requesters*PRESENCE_W-1:0] req_clear_mask;
  wire [           Requesters-1:0] req_u_write;
  wire [           Requesters-1:0] req_u_value;
  wire [           Requesters-1:0] req_valid;
  reg  [           Requesters-1:0] req_ok;
  wire [           Requesters-1:0] req_open;
  wire [           Requesters-1:0] grant;

  // Requester wait behind lookups
  wire [           Requesters-1:0] req_waiting;
  wire                             lk_held;
  reg  [          LookupWaitW-1:0] lk_wait_q;
  reg                              lk_free_q;
  reg  [           Requesters-1:0] owner_q;
  wire [           Requesters-1:0] owner_pick;
  wire [           Requesters-1:0] owner_first;
  wire                             owner_active;

  // Issue, the read of the set
  reg  [                 SetW-1:0] issue_set;
  reg  [                 TagW-1:0] issue_tag;
  reg  [                      1:0] issue_op;
  reg  [           PRESENCE_W-1:0] issue_set_mask;
  reg  [           PRESENCE_W-1:0] issue_clear_mask;
  reg                              issue_u_write;
  reg                              issue_u_value;
  wire                             issue_mark;
  wire                             issue_unmark;
  wire                             issue_valid;
  wire [                BankW-1:0] issue_bank;
  wire                             wb_room;

  // Address stage, the RAM controls are registered
  reg                              a_valid;
  reg                              a_respond;
  reg  [                      7:0] a_id;
  reg  [                 SetW-1:0] a_set;
  reg  [                 TagW-1:0] a_tag;
  reg  [                      1:0] a_op;
  reg  [           PRESENCE_W-1:0] a_set_mask;
  reg  [           PRESENCE_W-1:0] a_clear_mask;
  reg                              a_u_write;
  reg                              a_u_value;
  reg                              a_mark;
  reg                              a_unmark;
  wire                             a_release;
  wire                             a_after_c;
  wire                             a_after_w;

  // Compare stage
  reg                              c_valid;
  reg                              c_respond;
  reg  [                      7:0] c_id;
  reg  [                 SetW-1:0] c_set;
  reg  [                 TagW-1:0] c_tag;
  reg  [                      1:0] c_op;
  reg  [           PRESENCE_W-1:0] c_set_mask;
  reg  [           PRESENCE_W-1:0] c_clear_mask;
  reg                              c_u_write;
  reg                              c_u_value;
  reg                              c_mark;
  reg                              c_unmark;
  reg                              c_bypass;
  reg                              c_bypass_write;
  reg  [                WordW-1:0] c_bypass_word;
  reg                              c_update_behind;
  wire [                WordW-1:0] c_word;
  wire [                WordW-1:0] c_new_word;
  wire                             c_write;
  wire [                      1:0] c_status;
  wire [           PRESENCE_W-1:0] c_presence;
  wire                             c_unique;
  wire [                 TagW-1:0] c_victim_tag;
  wire [           PRESENCE_W-1:0] c_victim_presence;
  wire                             c_victim_unique;
  wire [                 WAYS-1:0] c_busy;
  wire                             c_take;
  wire [                 WAYS-1:0] c_target;
  wire                             c_alloc;
  wire                             c_release;
  wire                             c_mark_take;
  wire                             c_held;
  wire [          HeldUpdates-1:0] held_valid;
  wire [     HeldUpdates*TagW-1:0] held_tag;
  wire [            HeldMaskW-1:0] held_clear_mask;
  wire [          HeldUpdates-1:0] held_u_clear;

  // Write stage
  reg                              w_valid;
  reg  [                 SetW-1:0] w_set;
  reg  [                WordW-1:0] w_word;
  wire [                BankW-1:0] w_bank = w_set[BankW-1:0];
  wire                             w_push;

  // Write buffer
  wire [                Banks-1:0] wb_bank_free;
  wire [                Banks-1:0] wb_drain_valid;
  wire [           Banks*RowW-1:0] wb_drain_row;
  wire [          Banks*WordW-1:0] wb_drain_word;
  // Only the bound checker reads the buffered sets
  /* verilator lint_off UNUSEDSIGNAL */
  wire [              WbDepth-1:0] wb_valid;
  wire [         WbDepth*SetW-1:0] wb_set;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                             wb_lk_hit;
  wire [                WordW-1:0] wb_lk_word;
  wire                             wb_read_hit;
  wire [                WordW-1:0] wb_read_word;
  wire [             WbCountW-1:0] wb_count;

  // Banks
  wire [                Banks-1:0] bank_lookup;
  wire [                Banks-1:0] bank_read;
  wire [                Banks-1:0] bank_write;
  wire [          Banks*WordW-1:0] bank_rdata;
  wire [                Banks-1:0] bank_write_q;
  wire [           Banks*RowW-1:0] bank_row_q;
  wire [          Banks*WordW-1:0] bank_word_q;

  // Snoop lookup
  wire [                LineW-1:0] lk_line = se_lk_addr[OffsetW+:LineW];
  wire                             lk_active = se_lk_valid && !init_q;
  wire [                 SetW-1:0] lk_set = lk_line[SetW-1:0];
  reg                              lk_valid_s1;
  reg  [                 SetW-1:0] lk_set_s1;
  reg  [                 TagW-1:0] lk_tag_s1;
  reg                              lk_valid_s2;
  reg  [                 SetW-1:0] lk_set_s2;
  reg  [                 TagW-1:0] lk_tag_s2;
  wire [                BankW-1:0] lk_bank_s2;
  wire [                WordW-1:0] lk_word_s2;
  wire                             lk_from_write_s2;
  wire                             lk_from_bank_s2;
  reg  [                 WAYS-1:0] lk_match_s2;
  reg  [           PRESENCE_W-1:0] lk_presence_s2;
  reg                              lk_unique_s2;

  // Gather the three requesters
  assign req_valid = {sweep_active_q, se_up_valid, flt_req_valid};
  assign req_set[ReqProxy*SetW+:SetW] = proxy_line[SetW-1:0];
  assign req_tag[ReqProxy*TagW+:TagW] = proxy_line[LineW-1:SetW];
  // The reserved proxy op value is taken as UPDATE
  assign req_op[ReqProxy*2+:2] = (flt_req_op == OpDrop) ? OpUpdate : flt_req_op;
  assign req_set_mask[ReqProxy*PRESENCE_W+:PRESENCE_W] = flt_req_set_mask;
  assign req_clear_mask[ReqProxy*PRESENCE_W+:PRESENCE_W] = flt_req_clear_mask;
  assign req_u_write[ReqProxy] = flt_req_u_write;
  assign req_u_value[ReqProxy] = flt_req_u_value;
  assign req_set[ReqSnoop*SetW+:SetW] = snoop_line[SetW-1:0];
  assign req_tag[ReqSnoop*TagW+:TagW] = snoop_line[LineW-1:SetW];
  assign req_op[ReqSnoop*2+:2] = OpUpdate;
  assign req_set_mask[ReqSnoop*PRESENCE_W+:PRESENCE_W] = se_up_set_mask;
  assign req_clear_mask[ReqSnoop*PRESENCE_W+:PRESENCE_W] = se_up_clear_mask;
  assign req_u_write[ReqSnoop] = se_up_u_write;
  assign req_u_value[ReqSnoop] = se_up_u_value;
  assign req_set[ReqSweep*SetW+:SetW] = sweep_set_q;
  assign req_tag[ReqSweep*TagW+:TagW] = {TagW{1'b0}};
  assign req_op[ReqSweep*2+:2] = OpDrop;
  assign req_set_mask[ReqSweep*PRESENCE_W+:PRESENCE_W] = {PRESENCE_W{1'b0}};
  assign req_clear_mask[ReqSweep*PRESENCE_W+:PRESENCE_W] = sweep_mask_q;
  assign req_u_write[ReqSweep] = 1'b0;
  assign req_u_value[ReqSweep] = 1'b0;

  // Keep room in the write buffer for every write in flight
  assign wb_room = ({1'b0, wb_count} + {{WbCountW{1'b0}}, a_valid} + {{WbCountW{1'b0}}, c_valid} +
      {{WbCountW{1'b0}}, w_valid}) < WbDepth[WbCountW:0];

  // Admit a request whose bank is not taken by a lookup
  always @* begin : admit
    integer index;
    reg [BankW-1:0] bank;
    for (index = 0; index < Requesters; index = index + 1) begin
      bank = req_set[index*SetW+:BankW];
      req_ok[index] = req_valid[index] && !init_q && wb_room &&
          !(lk_active && (lk_set[BankW-1:0] == bank));
    end
  end

  // Give the lookup-free cycle after a pause to one requester alone, in rotation. A requester
  // that is still held then keeps this priority until taken, so no other requester adds writes
  // that it would have to wait for.
  mcb_rr_arb #(
      .N(Requesters)
  ) u_owner (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req_valid),
      .advance(lk_free_q && (owner_q == {Requesters{1'b0}})),
      .grant  (owner_pick)
  );

  assign owner_first = req_valid & ((owner_q != {Requesters{1'b0}}) ? owner_q :
      lk_free_q ? owner_pick : {Requesters{1'b0}});
  assign owner_active = owner_first != {Requesters{1'b0}};
  assign req_open = owner_active ? (req_ok & owner_first) : req_ok;

  mcb_rr_arb #(
      .N(Requesters)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req_open),
      .advance(1'b1),
      .grant  (grant)
  );

  assign flt_req_ready = grant[ReqProxy];
  assign se_up_ready   = grant[ReqSnoop];

  // Select the granted request
  always @* begin : select
    integer index;
    issue_set = {SetW{1'b0}};
    issue_tag = {TagW{1'b0}};
    issue_op = 2'd0;
    issue_set_mask = {PRESENCE_W{1'b0}};
    issue_clear_mask = {PRESENCE_W{1'b0}};
    issue_u_write = 1'b0;
    issue_u_value = 1'b0;
    for (index = 0; index < Requesters; index = index + 1) begin
      if (grant[index]) begin
        issue_set = issue_set | req_set[index*SetW+:SetW];
        issue_tag = issue_tag | req_tag[index*TagW+:TagW];
        issue_op = issue_op | req_op[index*2+:2];
        issue_set_mask = issue_set_mask | req_set_mask[index*PRESENCE_W+:PRESENCE_W];
        issue_clear_mask = issue_clear_mask | req_clear_mask[index*PRESENCE_W+:PRESENCE_W];
        issue_u_write = issue_u_write | req_u_write[index];
        issue_u_value = issue_u_value | req_u_value[index];
      end
    end
  end

  // Take or end a mark with an UPDATE
  assign issue_mark = grant[ReqProxy] && (flt_req_op == OpUpdate) && flt_req_mark;
  assign issue_unmark = grant[ReqProxy] && (flt_req_op == OpUpdate) && flt_req_unmark;

  assign issue_valid = |grant;
  assign issue_bank = issue_set[BankW-1:0];

  // Count the cycles with a lookup in which a requester is not taken. Lookups to any bank
  // count, because one that holds a bank also holds that bank's buffered writes.
  assign req_waiting = req_valid & ~grant;
  assign lk_held = lk_active && (req_waiting != {Requesters{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_wait_q <= {LookupWaitW{1'b0}};
      flt_lk_pause <= 1'b0;
      lk_free_q <= 1'b0;
      owner_q <= {Requesters{1'b0}};
    end else begin
      if ((req_waiting == {Requesters{1'b0}}) || lk_free_q) begin
        lk_wait_q <= {LookupWaitW{1'b0}};
      end else if (lk_held && !flt_lk_pause) begin
        lk_wait_q <= lk_wait_q + 1'b1;
      end
      flt_lk_pause <= lk_held && !flt_lk_pause && !lk_free_q && (lk_wait_q == PauseCount);
      lk_free_q <= flt_lk_pause;
      owner_q <= owner_first & ~grant;
    end
  end

  // Bank access: lookup, then the issue read, then the write stage, then the write buffer.
  // The controls are registered in the bank, so the RAM acts one cycle after this choice.
  genvar bank;
  generate
    for (bank = 0; bank < Banks; bank = bank + 1) begin : g_bank
      localparam [BankW-1:0] BankIndex = bank;
      wire drain = wb_drain_valid[bank];
      wire [RowW-1:0] row;
      wire [WordW-1:0] wdata;

      assign bank_lookup[bank] = lk_active && (lk_set[BankW-1:0] == BankIndex);
      assign bank_read[bank] = issue_valid && (issue_bank == BankIndex);
      assign bank_write[bank] = w_valid && (w_bank == BankIndex) && !bank_lookup[bank] &&
          !bank_read[bank];
      assign wb_bank_free[bank] = !bank_lookup[bank] && !bank_read[bank] &&
          !(w_valid && (w_bank == BankIndex));

      assign row = init_q ? init_row_q :
          bank_lookup[bank] ? lk_set[SetW-1:BankW] :
          bank_read[bank] ? issue_set[SetW-1:BankW] :
          bank_write[bank] ? w_set[SetW-1:BankW] : wb_drain_row[bank*RowW+:RowW];
      assign wdata = init_q ? {WordW{1'b0}} :
          bank_write[bank] ? w_word : wb_drain_word[bank*WordW+:WordW];

      mcb_filter_bank #(
          .ROWS  (Rows),
          .WORD_W(WordW),
          .SLICES(RamSlices)
      ) u_bank (
          .clk    (clk),
          .rst_n  (rst_n),
          .ce     (init_q || bank_lookup[bank] || bank_read[bank] || bank_write[bank] || drain),
          .we     (init_q || bank_write[bank] || drain),
          .row    (row),
          .wdata  (wdata),
          .rdata  (bank_rdata[bank*WordW+:WordW]),
          .write_q(bank_write_q[bank]),
          .row_q  (bank_row_q[bank*RowW+:RowW]),
          .word_q (bank_word_q[bank*WordW+:WordW])
      );
    end
  endgenerate

  // A write stage that lost its bank moves to the write buffer
  assign w_push = w_valid && !bank_write[w_bank];

  mcb_filter_wbuf #(
      .DEPTH (WbDepth),
      .SET_W (SetW),
      .BANK_W(BankW),
      .WORD_W(WordW)
  ) u_wbuf (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_valid(w_valid),
      .push_valid (w_push),
      .push_set   (w_set),
      .push_word  (w_word),
      .bank_free  (wb_bank_free),
      .drain_valid(wb_drain_valid),
      .drain_row  (wb_drain_row),
      .drain_word (wb_drain_word),
      .entry_valid(wb_valid),
      .entry_set  (wb_set),
      .lk_set     (lk_set_s2),
      .lk_hit     (wb_lk_hit),
      .lk_word    (wb_lk_word),
      .read_set   (a_set),
      .read_hit   (wb_read_hit),
      .read_word  (wb_read_word),
      .count      (wb_count)
  );

  // Find the newer words of the set in the address stage. The set read misses every write
  // that is not in the RAM when the read acts: the one in the compare stage, which will sit in
  // the write stage, and those now in the write stage or the write buffer, one per set.
  assign a_after_c = c_valid && (c_set == a_set);
  assign a_after_w = w_valid && (w_set == a_set);

  // Take the newest word from the registered bypass, else from the RAM
  assign c_word = !c_bypass ? bank_rdata[c_set[BankW-1:0]*WordW+:WordW] :
      c_bypass_write ? w_word : c_bypass_word;
  assign c_alloc = c_valid && c_respond && (c_op == OpAlloc);
  assign c_release = c_valid && c_respond && ((c_op == OpRelease) || c_unmark);
  // Mark only a way that the UPDATE keeps, because a way with no presence left is cleared
  assign c_mark_take = c_valid && c_respond && c_mark && (c_status == StatusHit) &&
      (c_presence != {PRESENCE_W{1'b0}});
  assign a_release = a_valid && a_respond && ((a_op == OpRelease) || a_unmark);

  // Offer the ALLOC in the address stage to the proxy's victim veto
  assign flt_check_valid = a_valid && a_respond && (a_op == OpAlloc);
  assign flt_check_set = a_set;
  assign flt_check_tag = a_id;

  // Show the proxy the updates of the answered set that were taken after it as if they had
  // been issued first: the one in the address stage and the one waiting at the update port.
  // Behind the input slot the snoop engine has already counted both as done.
  assign c_held = c_valid && c_respond && se_up_valid && (snoop_line[SetW-1:0] == c_set);
  assign held_valid = {c_valid && c_respond && c_update_behind, c_held};
  assign held_tag = {a_tag, snoop_line[LineW-1:SetW]};
  assign held_clear_mask = {a_clear_mask, se_up_clear_mask};
  assign held_u_clear = {a_u_write && !a_u_value, se_up_u_write && !se_up_u_value};

  // Busy ways of the set being read, from the marks
  mcb_filter_marks #(
      .TAGS (TAGS),
      .WAYS (WAYS),
      .SET_W(SetW)
  ) u_marks (
      .clk          (clk),
      .rst_n        (rst_n),
      .free_valid   (flt_free_valid),
      .free_tag     (flt_free_tag),
      .issue_set    (a_set),
      .issue_release(a_release),
      .issue_tag    (a_id),
      .c_alloc      (c_alloc),
      .c_release    (c_release),
      .c_take       (c_take),
      .c_mark       (c_mark_take),
      .c_tag        (c_id),
      .c_set        (c_set),
      .c_target     (c_target),
      .c_busy       (c_busy)
  );

  mcb_filter_rmw #(
      .WAYS      (WAYS),
      .TAG_W     (TagW),
      .PRESENCE_W(PRESENCE_W),
      .HELD      (HeldUpdates)
  ) u_rmw (
      .set_word       (c_word),
      .op             (c_op),
      .tag            (c_tag),
      .set_mask       (c_set_mask),
      .clear_mask     (c_clear_mask),
      .u_write        (c_u_write),
      .u_value        (c_u_value),
      .busy           (c_busy),
      .victim_allowed (!prx_victim_block),
      .held_valid     (held_valid),
      .held_tag       (held_tag),
      .held_clear_mask(held_clear_mask),
      .held_u_clear   (held_u_clear),
      .new_word       (c_new_word),
      .write          (c_write),
      .take           (c_take),
      .target         (c_target),
      .status         (c_status),
      .presence       (c_presence),
      .unique_bit     (c_unique),
      .victim_tag     (c_victim_tag),
      .victim_presence(c_victim_presence),
      .victim_unique  (c_victim_unique)
  );

  // Pipeline control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid <= 1'b0;
      a_respond <= 1'b0;
      c_valid <= 1'b0;
      c_respond <= 1'b0;
      w_valid <= 1'b0;
      flt_rsp_valid <= 1'b0;
      c_bypass <= 1'b0;
      c_bypass_write <= 1'b0;
      c_update_behind <= 1'b0;
    end else begin
      a_valid <= issue_valid;
      a_respond <= grant[ReqProxy];
      c_valid <= a_valid;
      c_respond <= a_respond;
      w_valid <= c_valid && c_write;
      c_bypass <= a_valid && ((a_after_c && c_write) || a_after_w || wb_read_hit);
      c_bypass_write <= a_valid && a_after_c && c_write;
      c_update_behind <= a_valid && a_respond && grant[ReqSnoop] && (snoop_line[SetW-1:0] == a_set);
      flt_rsp_valid <= c_valid && c_respond;
    end
  end

  // Pipeline payload; a dropped link never gains presence again
  always @(posedge clk) begin
    if (issue_valid) begin
      a_id <= flt_req_tag;
      a_set <= issue_set;
      a_tag <= issue_tag;
      a_op <= issue_op;
      a_set_mask <= issue_set_mask & ~dropped_q;
      a_clear_mask <= issue_clear_mask;
      a_u_write <= issue_u_write;
      a_u_value <= issue_u_value;
      a_mark <= issue_mark;
      a_unmark <= issue_unmark;
    end
    if (a_valid) begin
      c_id <= a_id;
      c_set <= a_set;
      c_tag <= a_tag;
      c_op <= a_op;
      c_set_mask <= a_set_mask;
      c_clear_mask <= a_clear_mask;
      c_u_write <= a_u_write;
      c_u_value <= a_u_value;
      c_mark <= a_mark;
      c_unmark <= a_unmark;
      c_bypass_word <= a_after_w ? w_word : wb_read_word;
    end
    if (c_valid) begin
      w_set  <= c_set;
      w_word <= c_new_word;
    end
    if (c_valid && c_respond) begin
      flt_rsp_tag <= c_id;
      flt_rsp_status <= c_status;
      flt_rsp_presence <= c_presence;
      flt_rsp_u <= c_unique;
      flt_rsp_victim_addr <= {c_victim_tag, c_set, {OffsetW{1'b0}}};
      flt_rsp_victim_presence <= c_victim_presence;
      flt_rsp_victim_u <= c_victim_unique;
    end
  end

  // Lookup address and read stages
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_valid_s1 <= 1'b0;
      lk_valid_s2 <= 1'b0;
    end else begin
      lk_valid_s1 <= lk_active;
      lk_valid_s2 <= lk_valid_s1;
    end
  end

  always @(posedge clk) begin
    if (lk_active) begin
      lk_set_s1 <= lk_set;
      lk_tag_s1 <= lk_line[LineW-1:SetW];
    end
    if (lk_valid_s1) begin
      lk_set_s2 <= lk_set_s1;
      lk_tag_s2 <= lk_tag_s1;
    end
  end

  // Lookup compare stage: newest contents from the write stage, then the write waiting in the
  // bank registers, then the write buffer, then the RAM
  assign lk_bank_s2 = lk_set_s2[BankW-1:0];
  assign lk_from_write_s2 = w_valid && (w_set == lk_set_s2);
  assign lk_from_bank_s2 = bank_write_q[lk_bank_s2] &&
      (bank_row_q[lk_bank_s2*RowW+:RowW] == lk_set_s2[SetW-1:BankW]);
  assign lk_word_s2 = lk_from_write_s2 ? w_word :
      lk_from_bank_s2 ? bank_word_q[lk_bank_s2*WordW+:WordW] :
      wb_lk_hit ? wb_lk_word : bank_rdata[lk_bank_s2*WordW+:WordW];

  always @* begin : lookup_compare
    integer way;
    reg [EntryW-1:0] entry;
    lk_presence_s2 = {PRESENCE_W{1'b0}};
    lk_unique_s2   = 1'b0;
    for (way = 0; way < WAYS; way = way + 1) begin
      entry = lk_word_s2[way*EntryW+:EntryW];
      lk_match_s2[way] = entry[0] && (entry[TagLsb+:TagW] == lk_tag_s2);
      if (lk_match_s2[way]) begin
        lk_presence_s2 = lk_presence_s2 | entry[PresenceLsb+:PRESENCE_W];
        lk_unique_s2   = lk_unique_s2 | ((UseU != 0) && entry[UniqueBit]);
      end
    end
  end

  // Answer in the compare stage, which keeps the RAM read inside the snoop engine's two cycles
  assign flt_lk_hit = lk_valid_s2 && (lk_match_s2 != {WAYS{1'b0}});
  assign flt_lk_presence = lk_valid_s2 ? lk_presence_s2 : {PRESENCE_W{1'b0}};
  assign flt_lk_u = lk_valid_s2 && lk_unique_s2;

  // Flag a lookup whose line is the victim answered to the proxy in the same cycle. The proxy
  // records that victim as busy only from the next cycle, and the lookup no longer finds it.
  assign flt_lk_victim = lk_valid_s2 && flt_rsp_valid && (flt_rsp_status == StatusVictim) &&
      (flt_rsp_victim_presence != {PRESENCE_W{1'b0}}) &&
      (flt_rsp_victim_addr[OffsetW+:LineW] == {lk_tag_s2, lk_set_s2});

  // Clear every set after reset, one row of every bank per cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_q <= 1'b1;
      init_row_q <= {RowW{1'b0}};
    end else if (init_q) begin
      init_row_q <= init_row_q + 1'b1;
      if (init_row_q == LastRow) begin
        init_q <= 1'b0;
      end
    end
  end

  // Decode a dropped link
  always @* begin : drop_decode
    integer link;
    for (link = 0; link < PRESENCE_W; link = link + 1) begin
      drop_new[link] = drop_valid && (drop_link == link[1:0]);
    end
  end

  assign sweep_start = !sweep_active_q && (drop_pending_q != {PRESENCE_W{1'b0}});

  // Sweep every set once per batch of dropped links
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped_q <= {PRESENCE_W{1'b0}};
      drop_pending_q <= {PRESENCE_W{1'b0}};
      sweep_active_q <= 1'b0;
      sweep_mask_q <= {PRESENCE_W{1'b0}};
      sweep_set_q <= {SetW{1'b0}};
    end else begin
      dropped_q <= dropped_q | drop_new;
      drop_pending_q <= (sweep_start ? {PRESENCE_W{1'b0}} : drop_pending_q) | drop_new;
      if (sweep_start) begin
        sweep_active_q <= 1'b1;
        sweep_mask_q <= drop_pending_q;
        sweep_set_q <= {SetW{1'b0}};
      end else if (grant[ReqSweep]) begin
        sweep_set_q <= sweep_set_q + 1'b1;
        if (sweep_set_q == LastSet) begin
          sweep_active_q <= 1'b0;
        end
      end
    end
  end

endmodule
