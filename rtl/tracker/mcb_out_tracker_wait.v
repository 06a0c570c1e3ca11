// Outbound tracker same-line store

module mcb_out_tracker_wait #(
    parameter integer NUM_LINKS    = 1,
    parameter integer ENTRIES      = 128,
    parameter integer SLOTS        = 8,
    parameter integer WAIT_ENTRIES = 32,
    parameter integer LINE_W       = 42,
    parameter integer TXNID_W      = 10,
    parameter integer EW           = $clog2(ENTRIES)
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire [NUM_LINKS-1:0] link_up,
    input wire [NUM_LINKS-1:0] link_down,

    // Die request at the tracker input
    input  wire               in_valid,
    output wire               in_ready,
    input  wire [        2:0] in_opcode,
    input  wire [ LINE_W-1:0] in_line,
    input  wire [TXNID_W-1:0] in_txnid,
    input  wire [        1:0] in_link,
    input  wire               in_given,
    input  wire [ LINE_W-1:0] next_line,
    input  wire               next_wb,

    // Line of a die SnpRespData just taken
    input wire              give_valid,
    input wire [LINE_W-1:0] give_line,

    // Entry table and its free pick
    input  wire [       ENTRIES-1:0] ent_valid,
    input  wire [ENTRIES*LINE_W-1:0] ent_line,
    input  wire [       ENTRIES-1:0] ent_hold,
    output wire [            EW-1:0] free_idx,

    // Links that take no more requests until they are UP or DOWN
    output reg [NUM_LINKS-1:0] link_full,

    // Request that takes the free entry
    output wire               alloc_fire,
    output wire [        2:0] alloc_opcode,
    output wire [ LINE_W-1:0] alloc_line,
    output wire [TXNID_W-1:0] alloc_txnid,
    output wire [        1:0] alloc_link,
    output wire               alloc_given
);

  // Shared include files define more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "mcb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer WAIT_W = $clog2(WAIT_ENTRIES + 1);

  // Pick a free entry a cycle ahead
  wire free_valid;

  /* verilator lint_off PINCONNECTEMPTY */
  // The load outputs are for callers that act in the pick cycle
  mcb_rr_pick #(
      .N      (ENTRIES),
      .INDEX_W(EW)
  ) u_free_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .request   (~ent_valid & ~ent_hold),
      .take      (alloc_fire),
      .load      (),
      .load_index(),
      .pick_valid(free_valid),
      .pick_index(free_idx)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Slot state
  reg  [        SLOTS-1:0] slot_valid_q;
  reg  [        SLOTS-1:0] slot_live_q;
  reg  [     SLOTS*EW-1:0] slot_entry_q;
  reg  [ SLOTS*LINE_W-1:0] slot_line_q;
  reg  [      SLOTS*3-1:0] slot_opcode_q;
  reg  [SLOTS*TXNID_W-1:0] slot_txnid_q;
  reg  [      SLOTS*2-1:0] slot_link_q;
  // Row s marks the slots that arrived before slot s, and those of them with the same line
  reg  [  SLOTS*SLOTS-1:0] slot_older_q;
  reg  [  SLOTS*SLOTS-1:0] slot_ahead_q;

  // Match and release registers
  reg                      line_hit_q;
  reg                      line_wb_q;
  reg                      release_valid_q;
  reg  [        SLOTS-1:0] release_slot_q;
  reg                      hit_entry_q;
  reg  [           EW-1:0] hit_idx_q;

  // Compare the next input line with the entries, the slots and this cycle's moves. An entry that
  // retires in this cycle still matches, and the store checks it again when it takes the request.
  wire                     store_fire;
  reg                      next_entry_hit;
  reg  [           EW-1:0] next_entry_idx;
  reg                      next_slot_hit;

  always @* begin : next_cam
    integer e;
    integer s;
    next_entry_hit = alloc_fire && (alloc_line == next_line);
    next_entry_idx = next_entry_hit ? free_idx : {EW{1'b0}};
    for (e = 0; e < ENTRIES; e = e + 1) begin
      if (ent_valid[e] && (ent_line[e*LINE_W+:LINE_W] == next_line)) begin
        next_entry_hit = 1'b1;
        next_entry_idx = next_entry_idx | e[EW-1:0];
      end
    end
    next_slot_hit = store_fire && (in_line == next_line);
    for (s = 0; s < SLOTS; s = s + 1) begin
      next_slot_hit = next_slot_hit || (slot_valid_q[s] && (slot_line_q[s*LINE_W+:LINE_W] == next_line));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_hit_q  <= 1'b0;
      line_wb_q   <= 1'b0;
      hit_entry_q <= 1'b0;
      hit_idx_q   <= {EW{1'b0}};
    end else begin
      line_hit_q  <= next_entry_hit || next_slot_hit;
      line_wb_q   <= next_wb;
      hit_entry_q <= next_entry_hit;
      hit_idx_q   <= next_entry_idx;
    end
  end

  // Take a tracked line into a slot, any other line into the free entry. A WriteBack of a tracked
  // line waits at the input instead, because the fabric port holds its WriteData only while the
  // WriteBack is in the REQ skid.
  wire store_room = !(&slot_valid_q);
  assign in_ready   = line_hit_q ? (store_room && !line_wb_q) : (free_valid && !release_valid_q);
  assign store_fire = in_valid && in_ready && line_hit_q;
  wire in_alloc = in_valid && in_ready && !line_hit_q;
  wire release_full;
  wire release_fire = release_valid_q && free_valid && !release_full;

  // Lowest free slot
  reg [SLOTS-1:0] free_slot;

  always @* begin : slot_pick
    integer s;
    reg found;
    found = 1'b0;
    for (s = 0; s < SLOTS; s = s + 1) begin
      free_slot[s] = !slot_valid_q[s] && !found;
      found = found || !slot_valid_q[s];
    end
  end

  // Read the released slot
  reg [        2:0] release_opcode;
  reg [ LINE_W-1:0] release_line;
  reg [TXNID_W-1:0] release_txnid;
  reg [        1:0] release_link;

  always @* begin : release_read
    integer s;
    release_opcode = 3'd0;
    release_line   = {LINE_W{1'b0}};
    release_txnid  = {TXNID_W{1'b0}};
    release_link   = 2'd0;
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (release_slot_q[s]) begin
        release_opcode = release_opcode | slot_opcode_q[s*3+:3];
        release_line   = release_line | slot_line_q[s*LINE_W+:LINE_W];
        release_txnid  = release_txnid | slot_txnid_q[s*TXNID_W+:TXNID_W];
        release_link   = release_link | slot_link_q[s*2+:2];
      end
    end
  end

  // Allocate from the store first
  assign alloc_fire   = release_fire || in_alloc;
  assign alloc_opcode = release_valid_q ? release_opcode : in_opcode;
  assign alloc_line   = release_valid_q ? release_line : in_line;
  assign alloc_txnid  = release_valid_q ? release_txnid : in_txnid;
  assign alloc_link   = release_valid_q ? release_link : in_link;

  // Stored requests are never WriteBacks
  wire in_give = give_valid && (give_line == in_line);
  assign alloc_given = !release_valid_q && (in_opcode == MCB_DREQ_WRITE_BACK) && (in_given || in_give);

  // Keep the share of entries for a link that is not UP. Requests of one line share a link, so
  // this holds back only requests whose link changed under a reprogrammed range table.
  reg [SLOTS-1:0] slot_link_full;

  always @* begin : link_share
    integer s;
    integer l;
    for (s = 0; s < SLOTS; s = s + 1) begin
      slot_link_full[s] = 1'b0;
      for (l = 0; l < NUM_LINKS; l = l + 1) begin
        slot_link_full[s] = slot_link_full[s] || (link_full[l] && (slot_link_q[s*2+:2] == l[1:0]));
      end
    end
  end

  assign release_full = |(release_slot_q & slot_link_full);

  // Pick the oldest slot whose line has no live entry and no earlier slot
  reg [SLOTS-1:0] slot_ready;
  reg [SLOTS-1:0] slot_oldest;

  always @* begin : release_pick
    integer s;
    for (s = 0; s < SLOTS; s = s + 1) begin
      slot_ready[s] = slot_valid_q[s] && !slot_live_q[s] && !slot_link_full[s] &&
          !(|(slot_valid_q & slot_ahead_q[s*SLOTS+:SLOTS])) &&
          !(release_fire && release_slot_q[s]);
    end
    for (s = 0; s < SLOTS; s = s + 1) begin
      slot_oldest[s] = slot_ready[s] && !(|(slot_ready & slot_older_q[s*SLOTS+:SLOTS]));
    end
  end

  // Hold the pick until the tracker has a free entry for it, and pick again if its link fills
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid_q <= 1'b0;
      release_slot_q  <= {SLOTS{1'b0}};
    end else if (!release_valid_q || release_fire || release_full) begin
      release_valid_q <= |slot_oldest;
      release_slot_q  <= slot_oldest;
    end
  end

  // Entry that a newly stored request waits for
  wire in_behind_release = release_fire && (release_line == in_line);
  wire in_live = in_behind_release || (hit_entry_q && ent_valid[hit_idx_q]);
  wire [EW-1:0] in_entry = in_behind_release ? free_idx : hit_idx_q;

  // Slot control
  always @(posedge clk or negedge rst_n) begin : slots
    integer s;
    integer t;
    if (!rst_n) begin
      slot_valid_q <= {SLOTS{1'b0}};
      slot_live_q  <= {SLOTS{1'b0}};
      slot_entry_q <= {(SLOTS * EW) {1'b0}};
      slot_older_q <= {(SLOTS * SLOTS) {1'b0}};
      slot_ahead_q <= {(SLOTS * SLOTS) {1'b0}};
    end else begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        if (store_fire && free_slot[s]) begin
          slot_valid_q[s] <= 1'b1;
          slot_live_q[s] <= in_live;
          slot_entry_q[s*EW+:EW] <= in_entry;
          for (t = 0; t < SLOTS; t = t + 1) begin
            slot_older_q[s*SLOTS+t] <= slot_valid_q[t];
            slot_ahead_q[s*SLOTS+t] <= slot_valid_q[t] && (slot_line_q[t*LINE_W+:LINE_W] == in_line);
          end
        end else begin
          if (release_fire && release_slot_q[s]) begin
            slot_valid_q[s] <= 1'b0;
          end

          // Follow the entry of the line, which is the released slot once it enters
          if (release_fire && (|(release_slot_q & slot_ahead_q[s*SLOTS+:SLOTS]))) begin
            slot_live_q[s] <= 1'b1;
            slot_entry_q[s*EW+:EW] <= free_idx;
          end else if (!ent_valid[slot_entry_q[s*EW+:EW]]) begin
            slot_live_q[s] <= 1'b0;
          end

          // A new slot is later than every other
          if (store_fire) begin
            slot_older_q[s*SLOTS+:SLOTS] <= slot_older_q[s*SLOTS+:SLOTS] & ~free_slot;
            slot_ahead_q[s*SLOTS+:SLOTS] <= slot_ahead_q[s*SLOTS+:SLOTS] & ~free_slot;
          end
        end
      end
    end
  end

  // Count the entries taken for each link that is not yet UP or DOWN
  reg [NUM_LINKS*WAIT_W-1:0] wait_count_q;

  always @(posedge clk or negedge rst_n) begin : wait_counts
    integer l;
    reg [WAIT_W-1:0] count;
    if (!rst_n) begin
      wait_count_q <= {(NUM_LINKS * WAIT_W) {1'b0}};
      link_full    <= {NUM_LINKS{1'b0}};
    end else begin
      for (l = 0; l < NUM_LINKS; l = l + 1) begin
        count = wait_count_q[l*WAIT_W+:WAIT_W];
        if (link_up[l] || link_down[l]) begin
          count = {WAIT_W{1'b0}};
        end else if (alloc_fire && (alloc_link == l[1:0]) &&
                     (count != WAIT_ENTRIES[WAIT_W-1:0])) begin
          count = count + {{(WAIT_W - 1) {1'b0}}, 1'b1};
        end
        wait_count_q[l*WAIT_W+:WAIT_W] <= count;
        link_full[l] <= (count == WAIT_ENTRIES[WAIT_W-1:0]);
      end
    end
  end

  // Slot fields
  always @(posedge clk) begin : fields
    integer s;
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (store_fire && free_slot[s]) begin
        slot_line_q[s*LINE_W+:LINE_W]    <= in_line;
        slot_opcode_q[s*3+:3]            <= in_opcode;
        slot_txnid_q[s*TXNID_W+:TXNID_W] <= in_txnid;
        slot_link_q[s*2+:2]              <= in_link;
      end
    end
  end

endmodule
