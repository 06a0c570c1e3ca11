// Filter pseudo-LRU tree

module mcb_filter_plru #(
    parameter integer WAYS = 16
) (
    input  wire [WAYS-2:0] tree,
    input  wire [WAYS-1:0] eligible,
    input  wire [WAYS-1:0] touch,
    output reg  [WAYS-1:0] victim,
    output reg  [WAYS-2:0] tree_next
);

  // Nodes are numbered as a heap: node n has children 2n+1 and 2n+2, way w is leaf WAYS-1+w.
  // A node bit of 0 sends the next victim to its lower half.
  localparam integer Nodes = 2 * WAYS - 1;
  localparam integer Levels = $clog2(WAYS);

  reg [Nodes-1:0] below_eligible;
  reg [Nodes-1:0] below_touch;

  // Gather eligible ways under every node
  always @* begin : gather_eligible
    integer node;
    below_eligible = {Nodes{1'b0}};
    for (node = Nodes - 1; node >= 0; node = node - 1) begin
      if (node >= WAYS - 1) begin
        below_eligible[node] = eligible[node-(WAYS-1)];
      end else begin
        below_eligible[node] = below_eligible[2*node+1] || below_eligible[2*node+2];
      end
    end
  end

  // Gather the touched way under every node
  always @* begin : gather_touch
    integer node;
    below_touch = {Nodes{1'b0}};
    for (node = Nodes - 1; node >= 0; node = node - 1) begin
      if (node >= WAYS - 1) begin
        below_touch[node] = touch[node-(WAYS-1)];
      end else begin
        below_touch[node] = below_touch[2*node+1] || below_touch[2*node+2];
      end
    end
  end

  // Choose the victim without walking the tree. An eligible way wins when every ancestor
  // points to its side or has nothing eligible on the other side.
  always @* begin : choose
    integer way;
    integer level;
    integer node;
    integer parent;
    reg wins;
    reg upper;
    for (way = 0; way < WAYS; way = way + 1) begin
      wins = eligible[way];
      node = way + WAYS - 1;
      for (level = 0; level < Levels; level = level + 1) begin
        parent = (node - 1) >> 1;
        upper  = (node == 2 * parent + 2);
        if (upper) begin
          wins = wins && (tree[parent] || !below_eligible[node-1]);
        end else begin
          wins = wins && (!tree[parent] || !below_eligible[node+1]);
        end
        node = parent;
      end
      victim[way] = wins;
    end
  end

  // Point every node on the touched way's path away from it
  always @* begin : update
    integer node;
    for (node = 0; node < WAYS - 1; node = node + 1) begin
      if (below_touch[2*node+1]) begin
        tree_next[node] = 1'b1;
      end else if (below_touch[2*node+2]) begin
        tree_next[node] = 1'b0;
      end else begin
        tree_next[node] = tree[node];
      end
    end
  end

endmodule
