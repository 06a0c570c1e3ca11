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
    input  wire [      7:0] c_tag,
    input  wire [SET_W-1:0] c_set,
    input  wire [ WAYS-1:0] c_target,
    output wire [ WAYS-1:0] c_busy
);

  localparam integer WayW = $clog2(WAYS);

  // Mark table
  reg  [      TAGS-1:0] valid_q;
  reg  [TAGS*SET_W-1:0] set_q;
  reg  [ TAGS*WayW-1:0] way_q;
  wire [      TAGS-1:0] valid_next;

  // Issue stage
  wire [      TAGS-1:0] set_hit;
  wire [      TAGS-1:0] counted;
  wire [ WAYS*TAGS-1:0] by_way;
  wire [      WAYS-1:0] busy_base;
  wire [      TAGS-1:0] keep_select;
  wire                  keep_hit;
  reg  [      WayW-1:0] keep_way;
  reg  [      WayW-1:0] c_way;

  // Compare stage
  reg  [      WAYS-1:0] busy_base_q;
  reg                   keep_hit_q;
  reg  [      WayW-1:0] keep_way_q;
  reg                   retry_q;
  wire [      WAYS-1:0] keep_onehot;

  // Compare every mark against the set being read. The marks that change at this edge are
  // left out: the free, the RELEASE's own tag, and the tag of the operation now in the
  // compare stage, whose new mark lies in another set because same-set requests stall.
  genvar tag;
  genvar way;
  generate
    for (tag = 0; tag < TAGS; tag = tag + 1) begin : g_tag
      wire [WayW-1:0] mark_way = way_q[tag*WayW+:WayW];
      wire freed = free_valid && (free_tag == tag);
      wire released = issue_release && (issue_tag == tag);
      wire changing = (c_alloc || c_release) && (c_tag == tag);

      assign set_hit[tag] = valid_q[tag] && (set_q[tag*SET_W+:SET_W] == issue_set);
      assign counted[tag] = set_hit[tag] && !freed && !released && !changing;
      for (way = 0; way < WAYS; way = way + 1) begin : g_way
        assign by_way[way*TAGS+tag] = counted[tag] && (mark_way == way);
      end

      // Keep the old mark of an ALLOC that ends in RETRY
      assign keep_select[tag] = set_hit[tag] && c_alloc && (c_tag == tag) && !freed && !released;

      // Apply the changes decided this cycle; a free in the same cycle is the later one
      assign valid_next[tag] = !freed && !(c_release && (c_tag == tag)) &&
          (valid_q[tag] || (c_alloc && c_take && (c_tag == tag)));

      always @(posedge clk) begin
        if (c_alloc && c_take && (c_tag == tag)) begin
          set_q[tag*SET_W+:SET_W] <= c_set;
          way_q[tag*WayW+:WayW]   <= c_way;
        end
      end
    end

    for (way = 0; way < WAYS; way = way + 1) begin : g_busy
      assign busy_base[way] = |by_way[way*TAGS+:TAGS];
    end
  endgenerate

  assign keep_hit = |keep_select;

  // Read the old way of the compare-stage tag
  always @* begin : keep_read
    integer index;
    keep_way = {WayW{1'b0}};
    for (index = 0; index < TAGS; index = index + 1) begin
      if (c_tag == index[7:0]) begin
        keep_way = way_q[index*WayW+:WayW];
      end
    end
  end

  // Register the marks and the busy ways for the compare stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {TAGS{1'b0}};
      busy_base_q <= {WAYS{1'b0}};
      keep_hit_q <= 1'b0;
      keep_way_q <= {WayW{1'b0}};
      retry_q <= 1'b0;
    end else begin
      valid_q <= valid_next;
      busy_base_q <= busy_base;
      keep_hit_q <= keep_hit;
      keep_way_q <= keep_way;
      retry_q <= c_alloc && !c_take;
    end
  end

  // Add back the mark a RETRY left in place
  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_keep
      assign keep_onehot[way] = keep_hit_q && retry_q && (keep_way_q == way);
    end
  endgenerate

  assign c_busy = busy_base_q | keep_onehot;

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
