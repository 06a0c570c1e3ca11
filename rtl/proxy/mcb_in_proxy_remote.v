// Inbound proxy remote phase

module mcb_in_proxy_remote #(
    parameter integer ENTRIES = 128,
    parameter integer PRESENCE_W = 3
) (
    input  wire                          clk,
    input  wire                          rst_n,
    // Lookup taken at accept, the activation that follows it, and its answer
    input  wire                          lookup_start,
    input  wire                          activate_valid,
    input  wire [   $clog2(ENTRIES)-1:0] activate_index,
    input  wire                          lookup_answer,
    // Filter ALLOC answer of a read
    input  wire                          alloc_valid,
    input  wire [   $clog2(ENTRIES)-1:0] alloc_index,
    input  wire [                   2:0] alloc_op,
    input  wire [                   1:0] alloc_link,
    input  wire [        PRESENCE_W-1:0] alloc_presence,
    input  wire                          alloc_u,
    // Snoop engine completion
    input  wire                          done_valid,
    input  wire [   $clog2(ENTRIES)-1:0] done_index,
    input  wire                          done_fwd_sent,
    input  wire [                   1:0] done_fwd_socket,
    input  wire                          done_dirty,
    input  wire                          done_data_valid,
    input  wire                          backinv_end,
    input  wire                          backinv_read,
    // Entry allocation
    input  wire                          new_valid,
    input  wire [   $clog2(ENTRIES)-1:0] new_index,
    // Entry lines, and a local-home snoop leaving the snoop table with the presence it cleared
    input  wire [        ENTRIES*42-1:0] ent_line,
    input  wire                          local_done_valid,
    input  wire [                  41:0] local_done_line,
    input  wire [        PRESENCE_W-1:0] local_done_clear,
    // Grant state of the home phase
    input  wire [         ENTRIES*2-1:0] home_state,
    // Decisions
    output wire                          start_valid,
    output wire                          home_alloc,
    output wire                          home_done,
    output wire                          end_valid,
    output wire                          grant_valid,
    output wire                          grant_comp,
    output wire                          grant_data,
    // Entry view
    output reg  [           ENTRIES-1:0] ent_remote_q,
    output reg  [         ENTRIES*2-1:0] ent_kind_q,
    output reg  [ENTRIES*PRESENCE_W-1:0] ent_targets_q,
    output reg  [ENTRIES*PRESENCE_W-1:0] ent_clear_q,
    output reg  [           ENTRIES-1:0] ent_data_q,
    output reg  [         ENTRIES*2-1:0] ent_fwd_socket_q,
    output reg  [           ENTRIES-1:0] ent_early_q,
    output wire [         ENTRIES*2-1:0] ent_state
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mcb_defs.vh"
  `include "mcb_flit.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Snoop engine request kinds
  localparam [1:0] KindSharedFwd = 2'd1;
  localparam [1:0] KindUnique = 2'd2;
  localparam [1:0] KindUniqueFwd = 2'd3;

  reg     [PRESENCE_W-1:0] others;
  reg     [PRESENCE_W-1:0] lowest;
  reg     [           1:0] kind;
  reg     [PRESENCE_W-1:0] targets;
  reg     [           1:0] grant_state;
  reg     [   ENTRIES-1:0] ent_granted_q;
  reg     [ ENTRIES*2-1:0] ent_grant_state_q;
  reg                      lookup_s1_q;
  reg     [   ENTRIES-1:0] ent_looked_q;
  wire                     alone;
  wire                     early_home;
  wire                     alloc_open;
  wire                     done_remote;
  wire    [           1:0] done_kind;
  integer                  i;

  // Choose the snoops from the other present sockets and U
  always @(*) begin
    others = alloc_presence;
    for (i = 0; i < PRESENCE_W; i = i + 1) begin
      if (alloc_link == i[1:0]) begin
        others[i] = 1'b0;
      end
    end
    lowest = others & ~(others -{{(PRESENCE_W - 1) {1'b0}}, 1'b1});
    if (alloc_u) begin
      kind = KindUniqueFwd;
    end else if (alloc_op == MCB_LOP_READ_SHARED[2:0]) begin
      kind = KindSharedFwd;
    end else begin
      kind = KindUnique;
    end
    targets = (kind == KindSharedFwd) ? lowest : others;
  end

  // Decide on the lookup when the entry activated and no other socket holds the line. Only an
  // active transaction on the line adds presence, so its ALLOC answer cannot show one later.
  assign alone = (others == {PRESENCE_W{1'b0}});
  assign early_home = lookup_answer && ent_looked_q[alloc_index] && alone;
  assign alloc_open = alloc_valid && !ent_early_q[alloc_index];

  assign start_valid = alloc_open && !alone;
  assign home_alloc = (alloc_open && alone) || early_home;
  assign home_done = (end_valid && !grant_valid) ||
      (backinv_end && backinv_read && !ent_early_q[done_index]);

  // Outcome of the phase: data forwarded to Q, dirty data at the home, or nothing
  assign done_remote = done_valid && ent_remote_q[done_index];
  assign done_kind = ent_kind_q[2*done_index+:2];
  assign end_valid = done_remote;
  assign grant_comp = done_remote && done_fwd_sent;
  assign grant_data = done_remote && !done_fwd_sent && done_data_valid;
  assign grant_valid = grant_comp || grant_data;

  always @(*) begin
    if (grant_data || (done_kind == KindUniqueFwd && done_dirty)) begin
      grant_state = MCB_STATE_M;
    end else if (done_kind == KindSharedFwd) begin
      grant_state = MCB_STATE_S;
    end else begin
      grant_state = MCB_STATE_E;
    end
  end

  // Entry registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_remote_q  <= {ENTRIES{1'b0}};
      ent_granted_q <= {ENTRIES{1'b0}};
      ent_data_q    <= {ENTRIES{1'b0}};
    end else begin
      if (new_valid) begin
        ent_remote_q[new_index]  <= 1'b0;
        ent_granted_q[new_index] <= 1'b0;
        ent_data_q[new_index]    <= 1'b0;
      end
      if (start_valid) begin
        ent_remote_q[alloc_index] <= 1'b1;
      end
      if (done_remote) begin
        ent_remote_q[done_index]  <= 1'b0;
        ent_granted_q[done_index] <= grant_valid;
        ent_data_q[done_index]    <= grant_data;
      end
    end
  end

  // Lookups that may decide: the entry activated in the cycle after its acceptance
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_s1_q  <= 1'b0;
      ent_looked_q <= {ENTRIES{1'b0}};
      ent_early_q  <= {ENTRIES{1'b0}};
    end else begin
      lookup_s1_q <= lookup_start;
      if (new_valid) begin
        ent_looked_q[new_index] <= 1'b0;
        ent_early_q[new_index]  <= 1'b0;
      end
      if (lookup_s1_q && activate_valid) begin
        ent_looked_q[activate_index] <= 1'b1;
      end
      if (lookup_answer) begin
        ent_looked_q[alloc_index] <= 1'b0;
      end
      if (early_home) begin
        ent_early_q[alloc_index] <= 1'b1;
      end
    end
  end

  // Every snooped socket ends in I after SnpUnique, so its presence is cleared at the RELEASE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_clear_q <= {ENTRIES * PRESENCE_W{1'b0}};
    end else begin
      if (new_valid) begin
        ent_clear_q[PRESENCE_W*new_index+:PRESENCE_W] <= {PRESENCE_W{1'b0}};
      end
      if (start_valid && (kind != KindSharedFwd)) begin
        ent_clear_q[PRESENCE_W*alloc_index+:PRESENCE_W] <= targets;
      end
    end
  end

  // Keep the snoops of a decided phase current until the snoop engine takes it. A local snoop
  // of the line that leaves the table after the decision drops the sockets it cleared, because
  // its filter update can still wait unseen by lookups, and may have downgraded the owner after
  // U was read, so the phase no longer forwards.
  wire alloc_local_done = local_done_valid && (ent_line[42*alloc_index+:42] == local_done_line);
  wire [PRESENCE_W-1:0] start_targets = alloc_local_done ? (targets & ~local_done_clear) : targets;
  wire [1:0] start_kind = (alloc_local_done && (kind == KindUniqueFwd)) ? KindUnique : kind;

  genvar g;
  generate
    for (g = 0; g < ENTRIES; g = g + 1) begin : g_fields
      wire start_here = start_valid && (alloc_index == g);
      wire done_here = done_remote && (done_index == g);
      wire local_here = local_done_valid && ent_remote_q[g] &&
          (ent_line[42*g+:42] == local_done_line);

      always @(posedge clk) begin
        if (start_here) begin
          ent_kind_q[2*g+:2] <= start_kind;
          ent_targets_q[PRESENCE_W*g+:PRESENCE_W] <= start_targets;
        end else if (local_here) begin
          ent_targets_q[PRESENCE_W*g+:PRESENCE_W] <=
              ent_targets_q[PRESENCE_W*g+:PRESENCE_W] & ~local_done_clear;
          if (ent_kind_q[2*g+:2] == KindUniqueFwd) begin
            ent_kind_q[2*g+:2] <= KindUnique;
          end
        end
        if (done_here) begin
          ent_grant_state_q[2*g+:2] <= grant_state;
          ent_fwd_socket_q[2*g+:2]  <= done_fwd_socket;
        end
      end
    end
  endgenerate

  // Grant state seen by the rest of the proxy
  generate
    for (g = 0; g < ENTRIES; g = g + 1) begin : g_state
      assign ent_state[2*g+:2] = ent_granted_q[g] ? ent_grant_state_q[2*g+:2] : home_state[2*g+:2];
    end
  endgenerate

endmodule
