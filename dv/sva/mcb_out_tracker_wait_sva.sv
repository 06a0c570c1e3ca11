// Same-line store checker

// Properties are disabled during the asynchronous reset on purpose
/* verilator lint_off SYNCASYNCNET */
module mcb_out_tracker_wait_sva #(
    parameter integer ENTRIES = 128,
    parameter integer SLOTS   = 8,
    parameter integer LINE_W  = 42,
    parameter integer EW      = 7
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      in_valid,
    input logic                      in_ready,
    input logic                      in_wb,
    input logic [        LINE_W-1:0] in_line,
    input logic                      line_hit,
    input logic [       ENTRIES-1:0] ent_valid,
    input logic [ENTRIES*LINE_W-1:0] ent_line,
    input logic                      store_fire,
    input logic [         SLOTS-1:0] free_slot,
    input logic [         SLOTS-1:0] slot_valid,
    input logic [         SLOTS-1:0] slot_live,
    input logic [      SLOTS*EW-1:0] slot_entry,
    input logic [  SLOTS*LINE_W-1:0] slot_line,
    input logic [   SLOTS*SLOTS-1:0] slot_older,
    input logic [   SLOTS*SLOTS-1:0] slot_ahead,
    input logic                      release_valid,
    input logic [         SLOTS-1:0] release_slot,
    input logic                      release_fire,
    input logic                      release_full,
    input logic [        LINE_W-1:0] release_line
);

  // Start checking after the first reset
  logic checking;
  /* verilator lint_off PINCONNECTEMPTY */
  mcb_sva_start u_start (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(),
      .checking  (checking)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Lines tracked by the entries and held by the slots
  logic in_tracked;
  logic in_stored;
  logic release_tracked;
  logic release_behind;
  logic live_off;
  logic order_off;
  logic older_off;
  logic follow_off;
  logic release_off;

  always_comb begin
    logic first;
    in_tracked = 1'b0;
    release_tracked = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (ent_valid[e] && (ent_line[e*LINE_W+:LINE_W] == in_line)) in_tracked = 1'b1;
      if (ent_valid[e] && (ent_line[e*LINE_W+:LINE_W] == release_line)) release_tracked = 1'b1;
    end
    in_stored = 1'b0;
    release_behind = 1'b0;
    live_off = 1'b0;
    order_off = 1'b0;
    older_off = 1'b0;
    follow_off = 1'b0;
    release_off = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_valid[s] && (slot_line[s*LINE_W+:LINE_W] == in_line)) in_stored = 1'b1;
      first = 1'b1;
      for (int t = 0; t < SLOTS; t++) begin
        if (release_slot[s] && slot_valid[t] && slot_older[s*SLOTS+t] &&
            (slot_line[t*LINE_W+:LINE_W] == release_line)) begin
          release_behind = 1'b1;
        end

        // Check one arrival order, with the same-line marks following the lines
        if ((s != t) && slot_valid[s] && slot_valid[t]) begin
          if (slot_older[s*SLOTS+t] == slot_older[t*SLOTS+s]) older_off = 1'b1;
          if (slot_ahead[s*SLOTS+t] != (slot_older[s*SLOTS+t] &&
              (slot_line[s*LINE_W+:LINE_W] == slot_line[t*LINE_W+:LINE_W]))) begin
            order_off = 1'b1;
          end
          if (slot_ahead[s*SLOTS+t]) first = 1'b0;
        end
      end

      // Check the entry followed by the first slot of a line
      for (int e = 0; e < ENTRIES; e++) begin
        if (slot_valid[s] && first && ent_valid[e] &&
            (ent_line[e*LINE_W+:LINE_W] == slot_line[s*LINE_W+:LINE_W]) &&
            (!slot_live[s] || (slot_entry[s*EW+:EW] != e[EW-1:0]))) begin
          follow_off = 1'b1;
        end
      end
      if (slot_valid[s] && slot_live[s] && ent_valid[slot_entry[s*EW+:EW]] &&
          (ent_line[slot_entry[s*EW+:EW]*LINE_W+:LINE_W] != slot_line[s*LINE_W+:LINE_W])) begin
        live_off = 1'b1;
      end

      // Check the held release
      if (release_valid && release_slot[s] && (!slot_valid[s] || !first || slot_live[s])) begin
        release_off = 1'b1;
      end
    end
    if (release_valid && !$onehot(release_slot)) release_off = 1'b1;
    if (older_off) order_off = 1'b1;
  end

  // A request whose line is tracked or stored goes into the store
  a_head_line_seen :
  assert property (@(posedge clk) disable iff (!checking)
      in_valid && (in_tracked || in_stored) |-> line_hit);

  // Store no WriteBack, whose WriteData the fabric port releases once the WriteBack is taken
  a_store_no_writeback :
  assert property (@(posedge clk) disable iff (!checking) store_fire |-> !in_wb);

  // Store only into a free slot
  a_store_free_slot :
  assert property (@(posedge clk) disable iff (!checking)
      store_fire |-> $onehot(free_slot) && ((free_slot & slot_valid) == '0));

  // Release the first stored request of a line, once its line has no live entry
  a_release_valid_slot :
  assert property (@(posedge clk) disable iff (!checking)
      release_valid |-> $onehot(release_slot) && ((release_slot & ~slot_valid) == '0));
  a_release_untracked :
  assert property (@(posedge clk) disable iff (!checking) release_fire |-> !release_tracked);
  a_release_in_order :
  assert property (@(posedge clk) disable iff (!checking) release_fire |-> !release_behind);

  // A held release is the first slot of its line and follows no entry
  a_store_release :
  assert property (@(posedge clk) disable iff (!checking) !release_off);

  // Keep a held release until the tracker takes it
  a_release_held :
  assert property (@(posedge clk) disable iff (!checking)
      release_valid && !release_fire && !release_full |=> release_valid && $stable(release_slot));

  // A slot follows an entry of its own line, the first slot of a line follows its live entry, and
  // the slots keep one arrival order (a_slot_order checks the order alone)
  a_store_entry_line :
  assert property (@(posedge clk) disable iff (!checking) !live_off);
  a_store_follows_entry :
  assert property (@(posedge clk) disable iff (!checking) !follow_off);
  a_store_order :
  assert property (@(posedge clk) disable iff (!checking) !order_off);
  a_slot_order :
  assert property (@(posedge clk) disable iff (!checking) !older_off);

  // The input stays ready for a tracked line other than a WriteBack while the store has room
  a_ready_with_room :
  assert property (@(posedge clk) disable iff (!checking)
      in_valid && line_hit && !in_wb && (slot_valid != '1) |-> in_ready);

endmodule
/* verilator lint_on SYNCASYNCNET */

bind mcb_out_tracker_wait mcb_out_tracker_wait_sva #(
    .ENTRIES(ENTRIES),
    .SLOTS  (SLOTS),
    .LINE_W (LINE_W),
    .EW     (EW)
) u_mcb_out_tracker_wait_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_valid     (in_valid),
    .in_ready     (in_ready),
    .in_wb        (in_opcode == MCB_DREQ_WRITE_BACK),
    .in_line      (in_line),
    .line_hit     (line_hit_q),
    .ent_valid    (ent_valid),
    .ent_line     (ent_line),
    .store_fire   (store_fire),
    .free_slot    (free_slot),
    .slot_valid   (slot_valid_q),
    .slot_live    (slot_live_q),
    .slot_entry   (slot_entry_q),
    .slot_line    (slot_line_q),
    .slot_older   (slot_older_q),
    .slot_ahead   (slot_ahead_q),
    .release_valid(release_valid_q),
    .release_slot (release_slot_q),
    .release_fire (release_fire),
    .release_full (release_full),
    .release_line (release_line)
);
