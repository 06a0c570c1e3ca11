// Fabric decode-error completion

module mcb_fabric_error (
    input wire clk,
    input wire rst_n,

    input wire        die_req_push,
    input wire [ 2:0] die_req_push_opcode,
    input wire [ 9:0] die_req_push_txnid,
    input wire [41:0] die_req_push_line,
    input wire        req_pop_s1,
    input wire        req_pop_remote_s1,
    input wire [ 2:0] req_opcode_s1,
    input wire [ 9:0] req_txnid_s1,

    // WriteBacks in the REQ skid whose data the die has given away
    input  wire        give_valid,
    input  wire [41:0] give_line,
    output wire        req_given_s1,

    input  wire err_req_valid_s1,
    output reg  err_req_ready_s1,

    input  wire         wd_valid_s1,
    output wire         wd_claim_s1,
    output wire         wd_ready_s1,
    input  wire [  9:0] wd_txnid_s1,
    input  wire [  9:0] wd_dbid_s1,
    input  wire [  1:0] wd_state_s1,
    input  wire         wd_dirty_s1,
    input  wire         wd_err_s1,
    input  wire [511:0] wd_data_s1,

    output wire         rel_valid,
    input  wire         rel_ready,
    output wire [  9:0] rel_txnid,
    output wire [  9:0] rel_dbid,
    output wire [  1:0] rel_state,
    output wire         rel_dirty,
    output wire         rel_err,
    output wire [511:0] rel_data,

    output wire       cmp_rsp_valid,
    input  wire       cmp_rsp_ready,
    output wire [9:0] cmp_rsp_txnid,
    output wire       cmp_dat_valid,
    input  wire       cmp_dat_ready,
    output wire [9:0] cmp_dat_txnid
);

  // Shared include files define more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "mcb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TXNID_W = MCB_TXNID_W;
  localparam integer LINE_ADDR_W = MCB_LINE_ADDR_W;
  localparam integer LINE_W = MCB_LINE_W;
  localparam integer SHADOW_ENTRIES = 2;
  localparam integer EARLY_ENTRIES = 2;
  localparam integer WAIT_ENTRIES = 4;
  localparam integer CMP_DEPTH = 4;
  localparam integer CMP_COUNT_W = $clog2(CMP_DEPTH) + 1;
  localparam integer EARLY_SEL_W = $clog2(EARLY_ENTRIES);
  localparam integer REL_W = 2 * TXNID_W + 2 + 1 + 1 + LINE_W;

  // REQ skid shadow
  reg  [SHADOW_ENTRIES-1:0] shadow_valid_q;
  reg  [SHADOW_ENTRIES-1:0] shadow_wb_q;
  reg  [       TXNID_W-1:0] shadow_txnid_q     [0:SHADOW_ENTRIES-1];
  reg  [   LINE_ADDR_W-1:0] shadow_line_q      [0:SHADOW_ENTRIES-1];
  reg  [SHADOW_ENTRIES-1:0] shadow_given_q;
  reg                       shadow_head_q;
  reg                       shadow_tail_q;

  // Early WriteData buffer
  reg  [ EARLY_ENTRIES-1:0] early_valid_q;
  reg  [ EARLY_ENTRIES-1:0] early_release_q;
  reg  [       TXNID_W-1:0] early_txnid_q      [ 0:EARLY_ENTRIES-1];
  reg  [       TXNID_W-1:0] early_dbid_q       [ 0:EARLY_ENTRIES-1];
  reg  [               1:0] early_state_q      [ 0:EARLY_ENTRIES-1];
  reg  [ EARLY_ENTRIES-1:0] early_dirty_q;
  reg  [ EARLY_ENTRIES-1:0] early_err_q;
  reg  [        LINE_W-1:0] early_data_q       [ 0:EARLY_ENTRIES-1];

  // WriteBacks waiting for data
  reg  [  WAIT_ENTRIES-1:0] wait_valid_q;
  reg  [       TXNID_W-1:0] wait_txnid_q       [  0:WAIT_ENTRIES-1];

  reg  [SHADOW_ENTRIES-1:0] shadow_hit;
  reg  [ EARLY_ENTRIES-1:0] early_hit_req;
  reg  [ EARLY_ENTRIES-1:0] early_free_pick;
  reg  [  WAIT_ENTRIES-1:0] wait_hit;
  reg  [  WAIT_ENTRIES-1:0] wait_free_pick;
  reg                       early_any_free;
  reg                       wait_any_free;
  reg                       pick_done;

  wire                      wd_shadow_hit;
  wire                      wd_wait_hit;
  wire                      wd_take_early;
  wire                      wd_absorb;
  wire                      req_is_read;
  wire                      req_is_evict;
  wire                      req_is_wb;
  wire                      req_data_here;
  wire                      req_fire;
  wire                      req_push_comp;
  wire                      req_alloc_wait;
  wire                      req_drop_early;
  wire                      req_same_take;
  wire                      cmp_rsp_push;
  wire [       TXNID_W-1:0] cmp_rsp_push_txnid;
  wire                      cmp_rsp_in_ready;
  wire                      cmp_dat_in_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  // Queue levels are watched by the bound checker only
  wire [   CMP_COUNT_W-1:0] cmp_rsp_count;
  wire [   CMP_COUNT_W-1:0] cmp_dat_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Match WriteData against the tables
  always @* begin : match
    integer i;
    for (i = 0; i < SHADOW_ENTRIES; i = i + 1) begin
      shadow_hit[i] = shadow_valid_q[i] && shadow_wb_q[i] && (shadow_txnid_q[i] == wd_txnid_s1);
    end
    for (i = 0; i < WAIT_ENTRIES; i = i + 1) begin
      wait_hit[i] = wait_valid_q[i] && (wait_txnid_q[i] == wd_txnid_s1);
    end
    for (i = 0; i < EARLY_ENTRIES; i = i + 1) begin
      early_hit_req[i] = early_valid_q[i] && !early_release_q[i] && (early_txnid_q[i] == req_txnid_s1);
    end
  end

  // Pick free entries
  always @* begin : pick
    integer i;
    early_free_pick = {EARLY_ENTRIES{1'b0}};
    wait_free_pick = {WAIT_ENTRIES{1'b0}};
    pick_done = 1'b0;
    for (i = 0; i < EARLY_ENTRIES; i = i + 1) begin
      early_free_pick[i] = !early_valid_q[i] && !pick_done;
      pick_done = pick_done || !early_valid_q[i];
    end
    early_any_free = pick_done;
    pick_done = 1'b0;
    for (i = 0; i < WAIT_ENTRIES; i = i + 1) begin
      wait_free_pick[i] = !wait_valid_q[i] && !pick_done;
      pick_done = pick_done || !wait_valid_q[i];
    end
    wait_any_free = pick_done;
  end

  // Claim WriteData for the fabric port
  assign wd_shadow_hit = |shadow_hit;
  assign wd_wait_hit = |wait_hit;
  assign wd_claim_s1 = wd_shadow_hit || wd_wait_hit;
  assign wd_take_early = wd_valid_s1 && wd_shadow_hit && early_any_free;
  assign wd_absorb = wd_valid_s1 && !wd_shadow_hit && wd_wait_hit && cmp_rsp_in_ready;
  assign wd_ready_s1 = wd_shadow_hit ? early_any_free : (wd_wait_hit && cmp_rsp_in_ready);

  // Accept decode-error requests
  assign req_is_read = (req_opcode_s1 == MCB_DREQ_READ_SHARED) ||
      (req_opcode_s1 == MCB_DREQ_READ_UNIQUE) || (req_opcode_s1 == MCB_DREQ_CLEAN_UNIQUE);
  assign req_is_evict = (req_opcode_s1 == MCB_DREQ_EVICT);
  assign req_is_wb = (req_opcode_s1 == MCB_DREQ_WRITE_BACK);
  assign req_same_take = wd_take_early && (wd_txnid_s1 == req_txnid_s1);
  assign req_data_here = (|early_hit_req) || req_same_take;

  always @* begin
    if (req_is_read) begin
      err_req_ready_s1 = cmp_dat_in_ready;
    end else if (req_is_evict || (req_is_wb && req_data_here)) begin
      err_req_ready_s1 = cmp_rsp_in_ready && !wd_absorb;
    end else if (req_is_wb) begin
      err_req_ready_s1 = wait_any_free;
    end else begin
      err_req_ready_s1 = 1'b0;
    end
  end

  assign req_fire = err_req_valid_s1 && err_req_ready_s1;
  assign req_push_comp = req_fire && (req_is_evict || (req_is_wb && req_data_here));
  assign req_alloc_wait = req_fire && req_is_wb && !req_data_here;
  assign req_drop_early = req_fire && req_is_wb;

  // Completion queues
  assign cmp_rsp_push = wd_absorb || req_push_comp;
  assign cmp_rsp_push_txnid = wd_absorb ? wd_txnid_s1 : req_txnid_s1;

  mcb_fifo #(
      .WIDTH(TXNID_W),
      .DEPTH(CMP_DEPTH)
  ) u_cmp_rsp_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cmp_rsp_push),
      .in_ready (cmp_rsp_in_ready),
      .in_data  (cmp_rsp_push_txnid),
      .out_valid(cmp_rsp_valid),
      .out_ready(cmp_rsp_ready),
      .out_data (cmp_rsp_txnid),
      .count    (cmp_rsp_count)
  );

  mcb_fifo #(
      .WIDTH(TXNID_W),
      .DEPTH(CMP_DEPTH)
  ) u_cmp_dat_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (req_fire && req_is_read),
      .in_ready (cmp_dat_in_ready),
      .in_data  (req_txnid_s1),
      .out_valid(cmp_dat_valid),
      .out_ready(cmp_dat_ready),
      .out_data (cmp_dat_txnid),
      .count    (cmp_dat_count)
  );

  // Release early data to the tracker
  // A released entry keeps its valid and data until taken, and the merge holds the entry it
  // shows, so a later release cannot replace the offered beat.
  wire [      EARLY_ENTRIES-1:0] early_rel_want = early_valid_q & early_release_q;
  wire [      EARLY_ENTRIES-1:0] early_rel_take;
  wire [EARLY_ENTRIES*REL_W-1:0] early_rel_data;

  /* verilator lint_off PINCONNECTEMPTY */
  mcb_rr_merge #(
      .N    (EARLY_ENTRIES),
      .WIDTH(REL_W),
      .SEL_W(EARLY_SEL_W)
  ) u_rel_merge (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(early_rel_want),
      .in_ready(early_rel_take),
      .in_data(early_rel_data),
      .out_valid(rel_valid),
      .out_ready(rel_ready),
      .out_data({rel_txnid, rel_dbid, rel_state, rel_dirty, rel_err, rel_data}),
      .out_source()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Mark the WriteBacks in the skid whose line the die has just answered with data
  reg [SHADOW_ENTRIES-1:0] shadow_give;

  always @* begin : give_match
    integer i;
    for (i = 0; i < SHADOW_ENTRIES; i = i + 1) begin
      shadow_give[i] = give_valid && shadow_valid_q[i] && shadow_wb_q[i] &&
          (shadow_line_q[i] == give_line);
    end
  end

  assign req_given_s1 = shadow_given_q[shadow_head_q];

  // Track WriteBacks inside the REQ skid
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_valid_q <= {SHADOW_ENTRIES{1'b0}};
      shadow_wb_q <= {SHADOW_ENTRIES{1'b0}};
      shadow_given_q <= {SHADOW_ENTRIES{1'b0}};
      shadow_head_q <= 1'b0;
      shadow_tail_q <= 1'b0;
    end else begin
      shadow_given_q <= shadow_given_q | shadow_give;
      if (req_pop_s1) begin
        shadow_valid_q[shadow_head_q] <= 1'b0;
        shadow_head_q <= !shadow_head_q;
      end
      if (die_req_push) begin
        shadow_valid_q[shadow_tail_q] <= 1'b1;
        shadow_wb_q[shadow_tail_q] <= (die_req_push_opcode == MCB_DREQ_WRITE_BACK);
        shadow_given_q[shadow_tail_q] <= 1'b0;
        shadow_tail_q <= !shadow_tail_q;
      end
    end
  end

  always @(posedge clk) begin
    if (die_req_push) begin
      shadow_txnid_q[shadow_tail_q] <= die_req_push_txnid;
      shadow_line_q[shadow_tail_q]  <= die_req_push_line;
    end
  end

  genvar e;
  generate
    for (e = 0; e < EARLY_ENTRIES; e = e + 1) begin : g_early

      // Hold, resolve and release early data
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          early_valid_q[e]   <= 1'b0;
          early_release_q[e] <= 1'b0;
        end else begin
          if (early_rel_take[e]) begin
            early_valid_q[e]   <= 1'b0;
            early_release_q[e] <= 1'b0;
          end
          if (req_drop_early && early_hit_req[e]) begin
            early_valid_q[e] <= 1'b0;
          end
          if (req_pop_remote_s1 && early_hit_req[e]) begin
            early_release_q[e] <= 1'b1;
          end
          if (wd_take_early && early_free_pick[e] && !(req_drop_early && req_same_take)) begin
            early_valid_q[e]   <= 1'b1;
            early_release_q[e] <= req_pop_remote_s1 && req_same_take;
          end
        end
      end

      assign early_rel_data[e*REL_W+:REL_W] = {
        early_txnid_q[e],
        early_dbid_q[e],
        early_state_q[e],
        early_dirty_q[e],
        early_err_q[e],
        early_data_q[e]
      };

      always @(posedge clk) begin
        if (wd_take_early && early_free_pick[e]) begin
          early_txnid_q[e] <= wd_txnid_s1;
          early_dbid_q[e]  <= wd_dbid_s1;
          early_state_q[e] <= wd_state_s1;
          early_dirty_q[e] <= wd_dirty_s1;
          early_err_q[e]   <= wd_err_s1;
          early_data_q[e]  <= wd_data_s1;
        end
      end

    end

    for (e = 0; e < WAIT_ENTRIES; e = e + 1) begin : g_wait

      // Allocate and retire waiting WriteBacks
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wait_valid_q[e] <= 1'b0;
        end else if (req_alloc_wait && wait_free_pick[e]) begin
          wait_valid_q[e] <= 1'b1;
        end else if (wd_absorb && wait_hit[e]) begin
          wait_valid_q[e] <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (req_alloc_wait && wait_free_pick[e]) begin
          wait_txnid_q[e] <= req_txnid_s1;
        end
      end

    end
  endgenerate

endmodule
