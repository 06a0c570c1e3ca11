// Inbound proxy entry fields

module mcb_in_proxy_fields #(
    parameter integer ENTRIES = 128,
    parameter integer GRANT_ENTRIES = 128,
    parameter integer PRESENCE_W = 1
) (
    input  wire                                     clk,
    // New request
    input  wire                                     new_valid,
    input  wire [              $clog2(ENTRIES)-1:0] new_index,
    input  wire [                             41:0] new_line,
    input  wire [                              1:0] new_link,
    input  wire [                              2:0] new_op,
    input  wire [                              9:0] new_txnid,
    // Activation
    input  wire                                     activate_valid,
    input  wire [              $clog2(ENTRIES)-1:0] activate_index,
    input  wire                                     activate_read,
    input  wire [        $clog2(GRANT_ENTRIES)-1:0] activate_grant,
    // Filter victim
    input  wire                                     victim_valid,
    input  wire [              $clog2(ENTRIES)-1:0] victim_index,
    input  wire [                             41:0] victim_line,
    input  wire [                   PRESENCE_W-1:0] victim_pres,
    // Presence cleared by a local-home snoop leaving the snoop table
    input  wire                                     done_valid,
    input  wire [                             41:0] done_line,
    input  wire [                   PRESENCE_W-1:0] done_clear,
    // Home CompData, and the grant decisions that end with RELEASE
    input  wire                                     home_valid,
    input  wire                                     home_direct,
    input  wire [              $clog2(ENTRIES)-1:0] home_index,
    input  wire [                              9:0] home_dbid,
    input  wire [                              1:0] home_state,
    input  wire                                     decide_valid,
    input  wire [              $clog2(ENTRIES)-1:0] decide_index,
    // Grant at the end of a remote phase (4S)
    input  wire                                     remote_valid,
    input  wire [              $clog2(ENTRIES)-1:0] remote_index,
    // Fields by entry
    output reg  [                   ENTRIES*42-1:0] ent_line,
    output reg  [                    ENTRIES*2-1:0] ent_link,
    output reg  [                    ENTRIES*3-1:0] ent_op,
    output reg  [                   ENTRIES*10-1:0] ent_txnid,
    output reg  [ENTRIES*$clog2(GRANT_ENTRIES)-1:0] ent_grant,
    output reg  [                   ENTRIES*10-1:0] ent_dbid,
    output reg  [                    ENTRIES*2-1:0] ent_state,
    output reg  [                   ENTRIES*42-1:0] ent_victim_line,
    output reg  [           ENTRIES*PRESENCE_W-1:0] ent_victim_pres,
    output reg  [                    ENTRIES*2-1:0] ent_fop
);

  localparam integer GrantW = $clog2(GRANT_ENTRIES);

  localparam [1:0] FltAlloc = 2'd0;
  localparam [1:0] FltUpdate = 2'd1;
  localparam [1:0] FltRelease = 2'd2;

  // A victim chosen in the cycle of the broadcast loses the same sockets
  wire [PRESENCE_W-1:0] victim_pres_new = (done_valid && (victim_line == done_line)) ?
      (victim_pres & ~done_clear) : victim_pres;

  genvar g;

  // Every field is a flat flop vector written per entry, so synthesis keeps flops and no memory
  generate
    for (g = 0; g < ENTRIES; g = g + 1) begin : g_entry
      wire new_here = new_valid && (new_index == g);
      wire activate_here = activate_valid && (activate_index == g);
      wire victim_here = victim_valid && (victim_index == g);
      wire home_here = home_valid && (home_index == g);
      wire decide_here = decide_valid && (decide_index == g);
      wire remote_here = remote_valid && (remote_index == g);
      wire done_here = done_valid && (ent_victim_line[42*g+:42] == done_line);

      always @(posedge clk) begin
        if (new_here) begin
          ent_line[42*g+:42]  <= new_line;
          ent_link[2*g+:2]    <= new_link;
          ent_op[3*g+:3]      <= new_op;
          ent_txnid[10*g+:10] <= new_txnid;
        end
        if (activate_here && activate_read) begin
          ent_grant[GrantW*g+:GrantW] <= activate_grant;
        end
        // Keep the victim's presence current until its back-invalidation snoops
        if (victim_here) begin
          ent_victim_line[42*g+:42] <= victim_line;
          ent_victim_pres[PRESENCE_W*g+:PRESENCE_W] <= victim_pres_new;
        end else if (done_here) begin
          ent_victim_pres[PRESENCE_W*g+:PRESENCE_W] <=
              ent_victim_pres[PRESENCE_W*g+:PRESENCE_W] & ~done_clear;
        end
        if (home_here) begin
          ent_dbid[10*g+:10] <= home_dbid;
          ent_state[2*g+:2]  <= home_state;
        end
      end

      // Filter operation of the entry's next request
      always @(posedge clk) begin
        if (decide_here || (home_here && home_direct) || remote_here) begin
          ent_fop[2*g+:2] <= FltRelease;
        end else if (activate_here) begin
          ent_fop[2*g+:2] <= activate_read ? FltAlloc : FltUpdate;
        end
      end
    end
  endgenerate

endmodule
