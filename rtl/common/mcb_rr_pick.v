// Rotating-priority registered pick

module mcb_rr_pick #(
    parameter integer N       = 128,
    parameter integer INDEX_W = (N > 1) ? $clog2(N) : 1,
    parameter integer RECHECK = 0
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire [      N-1:0] request,
    input  wire               take,
    output wire               load,
    output reg  [INDEX_W-1:0] load_index,
    output reg                pick_valid,
    output reg  [INDEX_W-1:0] pick_index
);

  // Search over a power-of-two span
  localparam integer SEARCH_W = (N > 1) ? $clog2(N) : 1;
  localparam integer SPAN = 1 << SEARCH_W;

  // Lowest set bit and its index, from a tree of pairwise merges
  function automatic [SEARCH_W:0] lowest;
    input [SPAN-1:0] bits;
    reg     [         SPAN-1:0] found;
    reg     [SPAN*SEARCH_W-1:0] index;
    reg     [     SEARCH_W-1:0] merged;
    integer                     level;
    integer                     node;
    begin
      found = bits;
      index = {(SPAN * SEARCH_W) {1'b0}};
      for (level = 0; level < SEARCH_W; level = level + 1) begin
        for (node = 0; node < (SPAN >> (level + 1)); node = node + 1) begin
          if (found[2*node]) begin
            merged = index[2*node*SEARCH_W+:SEARCH_W];
          end else begin
            merged = index[(2*node+1)*SEARCH_W+:SEARCH_W];
          end
          merged[level] = !found[2*node];
          index[node*SEARCH_W+:SEARCH_W] = merged;
          found[node] = found[2*node] || found[2*node+1];
        end
      end
      lowest = {found[0], index[SEARCH_W-1:0]};
    end
  endfunction

  reg started_q;

  // Decode the held pick into its own bit and the bits above it
  reg [SPAN-1:0] pick_bit;
  reg [SPAN-1:0] pick_above;
  always @* begin : decode
    integer level;
    integer low;
    pick_bit   = {{(SPAN - 1) {1'b0}}, 1'b1};
    pick_above = {SPAN{1'b0}};
    for (level = 0; level < SEARCH_W; level = level + 1) begin
      for (low = 0; low < (1 << level); low = low + 1) begin
        pick_bit[low+(1<<level)]   = pick_bit[low] && pick_index[level];
        pick_bit[low]              = pick_bit[low] && !pick_index[level];
        pick_above[low+(1<<level)] = pick_above[low] || !pick_index[level];
        pick_above[low]            = pick_above[low] && !pick_index[level];
      end
    end
  end

  // Pad the requests to the span
  reg [SPAN-1:0] request_span;
  always @* begin
    request_span         = {SPAN{1'b0}};
    request_span[N-1:0]  = request;
  end

  // Refill when empty or taken. With RECHECK set, a held pick whose request has gone is
  // replaced too, for callers whose request bits can clear without a take.
  wire held_gone = (RECHECK != 0) && pick_valid && !request_span[pick_index[SEARCH_W-1:0]];
  wire refill = !pick_valid || take || held_gone;

  // Hide the pick being taken, as its request bit clears a cycle later. The bits above
  // the held pick never include it, so only the wrap-around search needs the mask. The mask
  // follows pick_valid rather than take, which keeps take off the search and leaves it only the
  // refill gate. A held pick that is not taken loads nothing, and one that is rechecked has no
  // request bit left, so every load is the same.
  wire [SPAN-1:0] open_request = request_span & ~({SPAN{pick_valid}} & pick_bit);
  wire [SPAN-1:0] open_above = request_span & pick_above;

  // Search above the last winner, then from index zero
  wire [SEARCH_W:0] first_above = lowest(open_above);
  wire [SEARCH_W:0] first_any = lowest(open_request);

  // Until the first load the pointer sits at zero, so the search from zero decides alone
  wire use_above = started_q && first_above[SEARCH_W];

  assign load = refill && first_any[SEARCH_W];

  always @* begin
    load_index = {INDEX_W{1'b0}};
    if (use_above) begin
      load_index[SEARCH_W-1:0] = first_above[SEARCH_W-1:0];
    end else if (first_any[SEARCH_W]) begin
      load_index[SEARCH_W-1:0] = first_any[SEARCH_W-1:0];
    end
  end

  // Hold the winner, which also marks where the next search starts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q  <= 1'b0;
      pick_valid <= 1'b0;
      pick_index <= {INDEX_W{1'b0}};
    end else if (refill) begin
      pick_valid <= load;
      if (load) begin
        started_q  <= 1'b1;
        pick_index <= load_index;
      end
    end
  end

endmodule
