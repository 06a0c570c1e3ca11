// Fabric range decode

module mcb_fabric_decode #(
    parameter integer NUM_LINKS = 1
) (
    input  wire [     41:0] dec_line_s1,
    input  wire [      1:0] cfg_socket_id,
    input  wire [     15:0] cfg_range_valid,
    input  wire [16*42-1:0] cfg_range_base,
    input  wire [16*42-1:0] cfg_range_limit,
    input  wire [ 16*2-1:0] cfg_range_home,
    output reg  [     15:0] dec_first_s1,
    output wire             dec_remote_s1,
    output wire             dec_local_s1,
    output wire             dec_miss_s1,
    output reg  [      1:0] dec_home_s1,
    output wire [      1:0] dec_link_s1
);

  // Shared include files define more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "mcb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer RANGES = MCB_RANGE_ENTRIES;
  localparam integer LINE_W = MCB_LINE_ADDR_W;
  localparam integer SOCKET_W = MCB_SOCKET_W;
  localparam [SOCKET_W:0] LINKS = NUM_LINKS[SOCKET_W:0];

  reg [RANGES-1:0] dec_match_s1;
  reg dec_found;
  wire dec_hit_s1;
  wire [SOCKET_W-1:0] dec_link_raw_s1;
  wire dec_link_ok_s1;

  // Compare against every range
  always @* begin : compare
    integer i;
    for (i = 0; i < RANGES; i = i + 1) begin
      dec_match_s1[i] = cfg_range_valid[i] &&
          (cfg_range_base[i*LINE_W+:LINE_W] <= dec_line_s1) &&
          (dec_line_s1 <= cfg_range_limit[i*LINE_W+:LINE_W]);
    end
  end

  // Pick the lowest matching index
  always @* begin : pick
    integer i;
    dec_found = 1'b0;
    dec_first_s1 = {RANGES{1'b0}};
    for (i = 0; i < RANGES; i = i + 1) begin
      dec_first_s1[i] = dec_match_s1[i] && !dec_found;
      dec_found = dec_found || dec_match_s1[i];
    end
  end

  // Select the home socket
  always @* begin : select_home
    integer i;
    dec_home_s1 = {SOCKET_W{1'b0}};
    for (i = 0; i < RANGES; i = i + 1) begin
      dec_home_s1 = dec_home_s1 | ({SOCKET_W{dec_first_s1[i]}} & cfg_range_home[i*SOCKET_W+:SOCKET_W]);
    end
  end

  // Derive the link facing the home
  assign dec_link_raw_s1 = (dec_home_s1 < cfg_socket_id) ? dec_home_s1 : dec_home_s1 - 1'b1;

  // A home socket that has no link in this build decodes as a miss, so the tracker never sees a
  // link index it does not have.
  assign dec_link_ok_s1 = ({1'b0, dec_link_raw_s1} < LINKS);
  assign dec_link_s1 = dec_link_raw_s1;

  assign dec_hit_s1 = |dec_match_s1;
  assign dec_local_s1 = dec_hit_s1 && (dec_home_s1 == cfg_socket_id);
  assign dec_remote_s1 = dec_hit_s1 && !dec_local_s1 && dec_link_ok_s1;
  assign dec_miss_s1 = !dec_local_s1 && !dec_remote_s1;

endmodule
