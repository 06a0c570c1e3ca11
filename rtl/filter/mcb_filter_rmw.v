// Filter set compare and update

module mcb_filter_rmw #(
    parameter integer WAYS = 16,
    parameter integer TAG_W = 30,
    parameter integer PRESENCE_W = 1,
    parameter integer HELD = 1
) (
    input  wire [WAYS*(2+PRESENCE_W+((PRESENCE_W>1)?1 : 0)+TAG_W)+WAYS-2:0] set_word,
    input  wire [                                                      1:0] op,
    input  wire [                                                TAG_W-1:0] tag,
    input  wire [                                           PRESENCE_W-1:0] set_mask,
    input  wire [                                           PRESENCE_W-1:0] clear_mask,
    input  wire                                                             u_write,
    input  wire                                                             u_value,
    input  wire [                                                 WAYS-1:0] busy,
    input  wire                                                             victim_allowed,
    input  wire [                                                 HELD-1:0] held_valid,
    input  wire [                                           HELD*TAG_W-1:0] held_tag,
    input  wire [                                      HELD*PRESENCE_W-1:0] held_clear_mask,
    input  wire [                                                 HELD-1:0] held_u_clear,
    output wire [WAYS*(2+PRESENCE_W+((PRESENCE_W>1)?1 : 0)+TAG_W)+WAYS-2:0] new_word,
    output reg                                                              write,
    output wire                                                             take,
    output wire [                                                 WAYS-1:0] target,
    output reg  [                                                      1:0] status,
    output reg  [                                           PRESENCE_W-1:0] presence,
    output reg                                                              unique_bit,
    output reg  [                                                TAG_W-1:0] victim_tag,
    output reg  [                                           PRESENCE_W-1:0] victim_presence,
    output reg                                                              victim_unique
);

  // Operations; DROP is the link-down sweep and never comes from the proxy
  localparam [1:0] OpAlloc = 2'd0;
  localparam [1:0] OpUpdate = 2'd1;
  localparam [1:0] OpRelease = 2'd2;
  localparam [1:0] OpDrop = 2'd3;

  // Responses
  localparam [1:0] StatusHit = 2'd0;
  localparam [1:0] StatusAllocated = 2'd1;
  localparam [1:0] StatusMiss = 2'd1;
  localparam [1:0] StatusVictim = 2'd2;
  localparam [1:0] StatusRetry = 2'd3;

  // Way entry layout, the tree sits above the ways
  localparam integer UseU = (PRESENCE_W > 1) ? 1 : 0;
  localparam integer ValidBit = 0;
  localparam integer ReservedBit = 1;
  localparam integer PresenceLsb = 2;
  localparam integer UniqueBit = PresenceLsb + PRESENCE_W;
  localparam integer TagLsb = UniqueBit + UseU;
  localparam integer EntryW = TagLsb + TAG_W;
  localparam integer TreeW = WAYS - 1;
  localparam integer TreeLsb = WAYS * EntryW;

  // Unpacked ways
  wire [           WAYS-1:0] way_valid;
  wire [           WAYS-1:0] way_reserved;
  wire [           WAYS-1:0] way_unique;
  wire [WAYS*PRESENCE_W-1:0] way_presence;
  wire [     WAYS*TAG_W-1:0] way_tag;
  wire [          TreeW-1:0] tree = set_word[TreeLsb+:TreeW];

  // Decisions
  wire [           WAYS-1:0] match;
  wire [WAYS*PRESENCE_W-1:0] held_clear;
  wire [           WAYS-1:0] held_unique_clear;
  wire [           WAYS-1:0] free;
  wire [           WAYS-1:0] first_free;
  wire [           WAYS-1:0] eligible;
  wire [           WAYS-1:0] victim;
  wire [          TreeW-1:0] tree_next;
  wire                       hit;
  wire                       any_free;
  wire                       any_victim;
  wire                       allocating;

  // Updated ways
  reg  [           WAYS-1:0] next_valid;
  reg  [           WAYS-1:0] next_reserved;
  /* verilator lint_off UNUSEDSIGNAL */
  // U is stored only when there is more than one presence bit
  reg  [           WAYS-1:0] next_unique;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [WAYS*PRESENCE_W-1:0] next_presence;
  reg  [     WAYS*TAG_W-1:0] next_tag;
  reg  [           WAYS-1:0] changed;

  genvar way;
  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_way
      wire [EntryW-1:0] entry = set_word[way*EntryW+:EntryW];

      // Unpack one way
      assign way_valid[way] = entry[ValidBit];
      assign way_reserved[way] = entry[ReservedBit];
      assign way_presence[way*PRESENCE_W+:PRESENCE_W] = entry[PresenceLsb+:PRESENCE_W];
      assign way_tag[way*TAG_W+:TAG_W] = entry[TagLsb+:TAG_W];
      if (UseU != 0) begin : g_unique
        assign way_unique[way] = entry[UniqueBit];
        assign new_word[way*EntryW+:EntryW] = {
          next_tag[way*TAG_W+:TAG_W],
          next_unique[way],
          next_presence[way*PRESENCE_W+:PRESENCE_W],
          next_reserved[way],
          next_valid[way]
        };
      end else begin : g_no_unique
        assign way_unique[way] = 1'b0;
        assign new_word[way*EntryW+:EntryW] = {
          next_tag[way*TAG_W+:TAG_W],
          next_presence[way*PRESENCE_W+:PRESENCE_W],
          next_reserved[way],
          next_valid[way]
        };
      end

      // Compare the tag
      assign match[way] = entry[ValidBit] && (entry[TagLsb+:TAG_W] == tag);

      // Gather the clears of the held updates of this way
      reg [PRESENCE_W-1:0] clear;
      reg                  unique_clear;

      always @* begin : held_gather
        integer index;
        clear = {PRESENCE_W{1'b0}};
        unique_clear = 1'b0;
        for (index = 0; index < HELD; index = index + 1) begin
          if (held_valid[index] && entry[ValidBit] &&
              (entry[TagLsb+:TAG_W] == held_tag[index*TAG_W+:TAG_W])) begin
            clear = clear | held_clear_mask[index*PRESENCE_W+:PRESENCE_W];
            unique_clear = unique_clear || held_u_clear[index];
          end
        end
      end

      assign held_clear[way*PRESENCE_W+:PRESENCE_W] = clear;
      assign held_unique_clear[way] = unique_clear;
      assign free[way] = !entry[ValidBit];
      assign eligible[way] = entry[ValidBit] && !busy[way] && !entry[ReservedBit];
    end
  endgenerate

  // Choose the way an allocation takes
  assign hit = |match;
  assign first_free = free & ~(free - 1'b1);
  assign any_free = |free;
  assign any_victim = (|victim) && victim_allowed;
  assign target = hit ? match : (any_free ? first_free : victim);
  assign allocating = (op == OpAlloc) && (hit || any_free || any_victim);
  assign take = allocating;

  mcb_filter_plru #(
      .WAYS(WAYS)
  ) u_plru (
      .tree     (tree),
      .eligible (eligible),
      .touch    (allocating ? target : {WAYS{1'b0}}),
      .victim   (victim),
      .tree_next(tree_next)
  );

  assign new_word[TreeLsb+:TreeW] = tree_next;

  // Apply the operation to every way
  always @* begin : modify
    integer index;
    reg [PRESENCE_W-1:0] old_presence;
    reg [PRESENCE_W-1:0] merged;
    reg keep;
    for (index = 0; index < WAYS; index = index + 1) begin
      old_presence = way_presence[index*PRESENCE_W+:PRESENCE_W];
      next_valid[index] = way_valid[index];
      next_reserved[index] = way_reserved[index];
      next_unique[index] = way_unique[index];
      next_presence[index*PRESENCE_W+:PRESENCE_W] = old_presence;
      next_tag[index*TAG_W+:TAG_W] = way_tag[index*TAG_W+:TAG_W];
      changed[index] = 1'b0;
      merged = old_presence;
      keep = 1'b1;
      case (op)
        OpAlloc: begin
          if (target[index]) begin
            if (hit) begin
              next_presence[index*PRESENCE_W+:PRESENCE_W] = old_presence | set_mask;
              next_unique[index] = u_write ? u_value : way_unique[index];
            end else begin
              next_valid[index] = 1'b1;
              next_reserved[index] = !any_free;
              next_presence[index*PRESENCE_W+:PRESENCE_W] = set_mask;
              next_unique[index] = u_write && u_value;
              next_tag[index*TAG_W+:TAG_W] = tag;
            end
          end
        end
        OpUpdate, OpRelease: begin
          if (match[index]) begin
            merged = (old_presence & ~clear_mask) | set_mask;
            next_presence[index*PRESENCE_W+:PRESENCE_W] = merged;
            next_unique[index] = u_write ? u_value : way_unique[index];
            if (op == OpRelease) begin
              next_reserved[index] = 1'b0;
            end
            keep = (merged != {PRESENCE_W{1'b0}}) || busy[index] || next_reserved[index];
          end
        end
        OpDrop: begin
          if (way_valid[index]) begin
            merged = old_presence & ~clear_mask;
            next_presence[index*PRESENCE_W+:PRESENCE_W] = merged;
            changed[index] = (merged != old_presence);
            keep = (merged != {PRESENCE_W{1'b0}}) || busy[index] || way_reserved[index];
          end
        end
      endcase

      // Clear an emptied way whole
      if (!keep) begin
        next_valid[index] = 1'b0;
        next_reserved[index] = 1'b0;
        next_unique[index] = 1'b0;
        next_presence[index*PRESENCE_W+:PRESENCE_W] = {PRESENCE_W{1'b0}};
        next_tag[index*TAG_W+:TAG_W] = {TAG_W{1'b0}};
      end
    end
  end

  // Write back only when something changed
  always @* begin
    case (op)
      OpAlloc: write = allocating;
      OpUpdate, OpRelease: write = hit;
      OpDrop: write = |changed;
    endcase
  end

  // Report the state before the operation, with the held updates' clears applied to their ways
  always @* begin : report
    integer index;
    reg [PRESENCE_W-1:0] shown_presence;
    reg shown_unique;
    presence = {PRESENCE_W{1'b0}};
    unique_bit = 1'b0;
    victim_tag = {TAG_W{1'b0}};
    victim_presence = {PRESENCE_W{1'b0}};
    victim_unique = 1'b0;
    for (index = 0; index < WAYS; index = index + 1) begin
      shown_presence = way_presence[index*PRESENCE_W+:PRESENCE_W] &
          ~held_clear[index*PRESENCE_W+:PRESENCE_W];
      shown_unique = way_unique[index] && !held_unique_clear[index];
      if (match[index]) begin
        presence   = presence | shown_presence;
        unique_bit = unique_bit | shown_unique;
      end
      if (victim[index] && !hit && !any_free && victim_allowed) begin
        victim_tag = victim_tag | way_tag[index*TAG_W+:TAG_W];
        victim_presence = victim_presence | shown_presence;
        victim_unique = victim_unique | shown_unique;
      end
    end
    if (op == OpAlloc) begin
      if (hit) status = StatusHit;
      else if (any_free) status = StatusAllocated;
      else if (any_victim) status = StatusVictim;
      else status = StatusRetry;
    end else begin
      status = hit ? StatusHit : StatusMiss;
    end
  end

endmodule
