// Filter busy marks

module mcb_filter_marks #(
    parameter integer TAGS  = 256,
    parameter integer WAYS  = 16,
    parameter integer SET_W = 12
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             free_valid,
    input  wire [      7:0] free_tag,
    input  wire [SET_W-1:0] issue_set,
    input  wire             issue_release,
    input  wire [      7:0] issue_tag,
    input  wire             c_alloc,
    input  wire             c_release,
    input  wire             c_take,
    input  wire             c_mark,
    input  wire [      7:0] c_tag,
    input  wire [SET_W-1:0] c_set,
    input  wire [ WAYS-1:0] c_target,
    output wire [ WAYS-1:0] c_busy
);

  localparam integer WayW = $clog2(WAYS);
  localparam integer Nodes = 2 * TAGS - 1;
  localparam integer FirstLeaf = TAGS - 1;

  // Mark table
  reg  [      TAGS-1:0] valid_q;
  reg  [TAGS*SET_W-1:0] set_q;
  reg  [ TAGS*WayW-1:0] way_q;
  wire [      TAGS-1:0] valid_next;

  // Issue stage
  wire [      WAYS-1:0] busy_base;
  wire                  keep_hit;
  wire [      WayW-1:0] keep_way;
  reg  [      WayW-1:0] c_way;

  // Compare stage
  reg  [      WAYS-1:0] busy_base_q;
  reg                   keep_hit_q;
  reg  [      WayW-1:0] keep_way_q;
  reg                   retry_q;
  wire [      WAYS-1:0] keep_onehot;
  wire                  same_take;
  reg                   same_take_q;
  reg  [      WAYS-1:0] same_target_q;

  // Compare every mark against the set being read. The marks that change at this edge are
  // left out: the free, the RELEASE's own tag, and the tag of the operation now in the
  // compare stage, whose new mark is added in the next cycle when it lies in the same set.
  genvar tag;
  genvar node;
  genvar way;
  generate
    for (tag = 0; tag < TAGS; tag = tag + 1) begin : g_tag
      wire [WayW-1:0] mark_way = way_q[tag*WayW+:WayW];
      wire chosen = c_tag == tag;
      wire freed = free_valid && (free_tag == tag);
      wire released = issue_release && (issue_tag == tag);
      wire set_hit = valid_q[tag] && (set_q[tag*SET_W+:SET_W] == issue_set);
      wire counted = set_hit && !freed && !released && !((c_alloc || c_release) && chosen);
      wire written = ((c_alloc && c_take) || c_mark) && chosen;

      // Decode the busy way of a counted mark
      wire [WAYS-1:0] busy = counted ? {{(WAYS - 1) {1'b0}}, 1'b1} << mark_way : {WAYS{1'b0}};

      // Keep the old mark of an ALLOC that ends in RETRY
      wire keep = set_hit && c_alloc && chosen && !freed && !released;
      wire [WayW-1:0] old_way = chosen ? mark_way : {WayW{1'b0}};

      // Apply the changes decided this cycle; a free in the same cycle is the later one
      assign valid_next[tag] = !freed && !(c_release && chosen) && (valid_q[tag] || written);

      always @(posedge clk) begin
        if (written) begin
          set_q[tag*SET_W+:SET_W] <= c_set;
          way_q[tag*WayW+:WayW]   <= c_way;
        end
      end
    end

    // Sum the tags over a binary tree with the tags as leaves, node n over nodes 2n+1 and 2n+2.
    // Each tag gives its busy way one-hot, so every node is one word OR rather than the tree
    // being one wide OR per way, which keeps the simulator's code small.
    for (node = 0; node < Nodes; node = node + 1) begin : g_node
      wire [WAYS-1:0] busy;
      wire            keep;
      wire [WayW-1:0] old_way;

      if (node < FirstLeaf) begin : g_sum
        assign busy = g_node[2*node+1].busy | g_node[2*node+2].busy;
        assign keep = g_node[2*node+1].keep || g_node[2*node+2].keep;
        assign old_way = g_node[2*node+1].old_way | g_node[2*node+2].old_way;
      end else begin : g_leaf
        assign busy = g_tag[node-FirstLeaf].busy;
        assign keep = g_tag[node-FirstLeaf].keep;
        assign old_way = g_tag[node-FirstLeaf].old_way;
      end
    end
  endgenerate

  assign busy_base = g_node[0].busy;
  assign keep_hit = g_node[0].keep;
  assign keep_way = g_node[0].old_way;

  // Note a mark that the compare stage takes in the set being read, unless freed or released
  // at this edge
  assign same_take = (c_set == issue_set) && ((c_alloc && c_take) || c_mark) &&
      !(free_valid && (free_tag == c_tag)) && !(issue_release && (issue_tag == c_tag));

  // Register the marks and the busy ways for the compare stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {TAGS{1'b0}};
      busy_base_q <= {WAYS{1'b0}};
      keep_hit_q <= 1'b0;
      keep_way_q <= {WayW{1'b0}};
      retry_q <= 1'b0;
      same_take_q <= 1'b0;
    end else begin
      valid_q <= valid_next;
      busy_base_q <= busy_base;
      keep_hit_q <= keep_hit;
      keep_way_q <= keep_way;
      retry_q <= c_alloc && !c_take;
      same_take_q <= same_take;
    end
  end

  always @(posedge clk) begin
    same_target_q <= c_target;
  end

  // Add back the mark a RETRY left in place
  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_keep
      assign keep_onehot[way] = keep_hit_q && retry_q && (keep_way_q == way);
    end
  endgenerate

  assign c_busy = busy_base_q | keep_onehot | (same_take_q ? same_target_q : {WAYS{1'b0}});

  // Encode the way an ALLOC took
  always @* begin : encode
    integer index;
    c_way = {WayW{1'b0}};
    for (index = 0; index < WAYS; index = index + 1) begin
      if (c_target[index]) begin
        c_way = c_way | index[WayW-1:0];
      end
    end
  end

endmodule
