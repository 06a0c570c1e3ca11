// Tracker snoop-table states

module mcb_out_tracker_rsnp_state #(
    parameter integer NUM_LINKS    = 1,
    parameter integer ENTRIES      = 128,
    parameter integer RSNP_ENTRIES = 64,
    parameter integer RETIRES      = 4,
    parameter integer TOTAL        = NUM_LINKS * RSNP_ENTRIES,
    parameter integer FW           = $clog2(TOTAL),
    parameter integer RW           = $clog2(RSNP_ENTRIES),
    parameter integer EW           = $clog2(ENTRIES),
    parameter integer LINE_W       = 42
) (
    input wire clk,
    input wire rst_n,

    // Intake
    input  wire [   NUM_LINKS-1:0] free_take,
    output wire [   NUM_LINKS-1:0] free_valid,
    output wire [NUM_LINKS*RW-1:0] free_idx,
    input  wire                    alloc_valid,
    input  wire [          FW-1:0] alloc_flat,
    input  wire [      LINE_W-1:0] alloc_line,

    // Tracker entries
    input wire [       ENTRIES-1:0] ent_valid,
    input wire [ENTRIES*LINE_W-1:0] ent_line,
    input wire [       ENTRIES-1:0] ent_wb,
    input wire [       ENTRIES-1:0] ent_evict,
    input wire [       ENTRIES-1:0] ent_wd,
    input wire [       ENTRIES-1:0] ent_partial,
    input wire [       ENTRIES-1:0] ent_answered,
    input wire                      new_valid,
    input wire [            EW-1:0] new_idx,
    input wire [        LINE_W-1:0] new_line,
    input wire                      home_comp_valid,
    input wire [            EW-1:0] home_comp_idx,
    input wire                      wd_event_valid,
    input wire                      wd_event_given,
    input wire [            EW-1:0] wd_event_idx,
    input wire [       RETIRES-1:0] retire_valid,
    input wire [    RETIRES*EW-1:0] retire_idx,

    // Work picks
    output wire          die_pick_valid,
    output wire [FW-1:0] die_pick_idx,
    input  wire          die_take,
    output wire          ans_i_pick_valid,
    output wire [FW-1:0] ans_i_pick_idx,
    input  wire          ans_i_take,
    output wire          lb_pick_valid,
    output wire [FW-1:0] lb_pick_idx,
    output wire [EW-1:0] lb_rd_idx,
    input  wire          lb_rd_grant,

    // Die answers
    output reg  [TOTAL-1:0] rs_sent,
    input  wire             rsp_push,
    input  wire [   FW-1:0] rsp_flat,
    input  wire             dat_take,
    input  wire [   FW-1:0] dat_flat,

    // Die answers with data, and the WriteBacks they give away
    input  wire [       TOTAL-1:0] dat_sel,
    input  wire [TOTAL*LINE_W-1:0] rs_line,
    output reg  [     ENTRIES-1:0] ent_given,
    output reg                     give_valid_q,
    output reg  [      LINE_W-1:0] give_line_q,

    // WriteBacks whose buffer a snoop still waits to read
    output reg [ENTRIES-1:0] ent_buffer_wait
);

  // Entry states
  localparam [2:0] ST_FREE = 3'd0;
  localparam [2:0] ST_LOOKUP = 3'd1;
  localparam [2:0] ST_WAIT_RETIRE = 3'd2;
  localparam [2:0] ST_WAIT_WD = 3'd3;
  localparam [2:0] ST_DIE = 3'd4;
  localparam [2:0] ST_SENT = 3'd5;
  localparam [2:0] ST_ANS_I = 3'd6;
  localparam [2:0] ST_ANS_LB = 3'd7;

  reg [TOTAL*3-1:0] rs_state_q;
  reg [TOTAL*3-1:0] rs_state_next;
  reg [     EW-1:0] rs_wait_q     [0:TOTAL-1];

  reg [  TOTAL-1:0] rs_free;
  reg [  TOTAL-1:0] rs_die;
  reg [  TOTAL-1:0] rs_ans_i;
  reg [  TOTAL-1:0] rs_ans_lb;

  always @* begin : state_flags
    integer t;
    for (t = 0; t < TOTAL; t = t + 1) begin
      rs_free[t]   = (rs_state_q[t*3+:3] == ST_FREE);
      rs_die[t]    = (rs_state_q[t*3+:3] == ST_DIE);
      rs_sent[t]   = (rs_state_q[t*3+:3] == ST_SENT);
      rs_ans_i[t]  = (rs_state_q[t*3+:3] == ST_ANS_I);
      rs_ans_lb[t] = (rs_state_q[t*3+:3] == ST_ANS_LB);
    end
  end

  // Free entry of each link, chosen a cycle ahead
  genvar gl;
  generate
    for (gl = 0; gl < NUM_LINKS; gl = gl + 1) begin : g_free
      /* verilator lint_off PINCONNECTEMPTY */
      // The load outputs are for callers that act in the pick cycle
      mcb_rr_pick #(
          .N      (RSNP_ENTRIES),
          .INDEX_W(RW)
      ) u_free_pick (
          .clk       (clk),
          .rst_n     (rst_n),
          .request   (rs_free[gl*RSNP_ENTRIES+:RSNP_ENTRIES]),
          .take      (free_take[gl]),
          .load      (),
          .load_index(),
          .pick_valid(free_valid[gl]),
          .pick_index(free_idx[gl*RW+:RW])
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end
  endgenerate

  // Mark a WriteBack of the line given away when the die answers with data. The die sends the
  // WriteBack's own data while its Comp is outstanding, so the buffer must not send it again.
  // The registered line also goes to the fabric port, which marks a WriteBack still on its way
  // in.
  wire [LINE_W-1:0] dat_line;

  mcb_onehot_mux #(
      .N    (TOTAL),
      .WIDTH(LINE_W)
  ) u_dat_line_mux (
      .select  (dat_sel),
      .in_data (rs_line),
      .out_data(dat_line)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      give_valid_q <= 1'b0;
    end else begin
      give_valid_q <= dat_take;
    end
  end

  always @(posedge clk) begin
    if (dat_take) begin
      give_line_q <= dat_line;
    end
  end

  // Match the line against the live WriteBacks, and register the hit
  always @(posedge clk or negedge rst_n) begin : give_cam
    integer e;
    if (!rst_n) begin
      ent_given <= {ENTRIES{1'b0}};
    end else begin
      for (e = 0; e < ENTRIES; e = e + 1) begin
        ent_given[e] <= give_valid_q && ent_valid[e] && ent_wb[e] &&
            (ent_line[e*LINE_W+:LINE_W] == give_line_q);
      end
    end
  end

  // Stage 1, tracker CAM
  reg               s1_valid_q;
  reg [     FW-1:0] s1_flat_q;
  reg [ LINE_W-1:0] s1_line_q;
  reg [ENTRIES-1:0] s1_hit;

  // A WriteBack taken in this cycle with its data given away counts as a live entry, so the snoop
  // is answered I here rather than at the die
  always @* begin : cam
    integer e;
    for (e = 0; e < ENTRIES; e = e + 1) begin
      s1_hit[e] = (ent_valid[e] && (ent_line[e*LINE_W+:LINE_W] == s1_line_q)) ||
          (new_valid && (new_idx == e[EW-1:0]) && (new_line == s1_line_q));
    end
  end

  // Stage 2, decide from the live entry
  reg               s2_valid_q;
  reg [     FW-1:0] s2_flat_q;
  reg [ENTRIES-1:0] s2_hit_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= alloc_valid;
      s2_valid_q <= s1_valid_q;
    end
  end

  always @(posedge clk) begin
    s1_flat_q <= alloc_flat;
    s1_line_q <= alloc_line;
    s2_flat_q <= s1_flat_q;
    s2_hit_q  <= s1_hit;
  end

  wire [ENTRIES-1:0] s2_live = s2_hit_q & ent_valid;
  wire               s2_any = |s2_live;
  wire               s2_wb = |(s2_live & ent_wb);
  wire               s2_wd = |(s2_live & ent_wd);
  wire               s2_evict = |(s2_live & ent_evict);
  wire               s2_partial = |(s2_live & ent_partial);
  wire               s2_answered = |(s2_live & ent_answered);
  wire               s2_given = |(s2_live & ent_given);
  reg  [     EW-1:0] s2_idx;
  reg                s2_retire_now;

  always @* begin : s2_encode
    integer e;
    integer p;
    s2_idx = {EW{1'b0}};
    for (e = 0; e < ENTRIES; e = e + 1) begin
      s2_idx = s2_idx | (s2_live[e] ? e[EW-1:0] : {EW{1'b0}});
    end
    s2_retire_now = 1'b0;
    for (p = 0; p < RETIRES; p = p + 1) begin
      s2_retire_now = s2_retire_now || (retire_valid[p] && (retire_idx[p*EW+:EW] == s2_idx));
    end
  end

  wire s2_wd_now = wd_event_valid && (wd_event_idx == s2_idx);
  wire s2_answered_now = (lb_rd_grant && (lb_rd_idx == s2_idx)) || (s2_wd_now && wd_event_given);
  wire s2_home_comp_now = home_comp_valid && (home_comp_idx == s2_idx);
  reg [2:0] s2_state;

  always @* begin
    if (!s2_any) begin
      s2_state = ST_DIE;
    end else if (s2_wb && (s2_answered || s2_given || s2_answered_now || s2_home_comp_now)) begin
      s2_state = ST_ANS_I;
    end else if (s2_wb) begin
      s2_state = (s2_wd || s2_wd_now) ? ST_ANS_LB : ST_WAIT_WD;
    end else if (s2_evict) begin
      s2_state = ST_ANS_I;
    end else if (s2_partial) begin
      s2_state = s2_retire_now ? ST_DIE : ST_WAIT_RETIRE;
    end else begin
      s2_state = ST_DIE;
    end
  end

  always @(posedge clk) begin
    if (s2_valid_q) begin
      rs_wait_q[s2_flat_q] <= s2_idx;
    end
  end

  // Mark a WriteBack while a snoop waits to read its buffer. A link-down can complete and retire
  // the WriteBack first, and the tracker keeps such an entry out of its free pool until the read,
  // so a new WriteBack cannot overwrite the line before it is read.
  wire s2_buffer = s2_valid_q && ((s2_state == ST_ANS_LB) || (s2_state == ST_WAIT_WD));

  always @(posedge clk or negedge rst_n) begin : buffer_waits
    integer e;
    if (!rst_n) begin
      ent_buffer_wait <= {ENTRIES{1'b0}};
    end else begin
      for (e = 0; e < ENTRIES; e = e + 1) begin
        if (s2_buffer && s2_live[e]) begin
          ent_buffer_wait[e] <= 1'b1;
        end else if ((lb_rd_grant && (lb_rd_idx == e[EW-1:0])) ||
                     (wd_event_valid && wd_event_given && (wd_event_idx == e[EW-1:0]))) begin
          ent_buffer_wait[e] <= 1'b0;
        end
      end
    end
  end

  // Pickers for each kind of work
  /* verilator lint_off PINCONNECTEMPTY */
  // The load outputs are for callers that act in the pick cycle
  mcb_rr_pick #(
      .N      (TOTAL),
      .INDEX_W(FW)
  ) u_die_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .request   (rs_die),
      .take      (die_take),
      .load      (),
      .load_index(),
      .pick_valid(die_pick_valid),
      .pick_index(die_pick_idx)
  );

  mcb_rr_pick #(
      .N      (TOTAL),
      .INDEX_W(FW)
  ) u_ans_i_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .request   (rs_ans_i),
      .take      (ans_i_take),
      .load      (),
      .load_index(),
      .pick_valid(ans_i_pick_valid),
      .pick_index(ans_i_pick_idx)
  );

  // Snoops waiting on a buffer that another snoop has just read move to ANS_I without a take
  mcb_rr_pick #(
      .N      (TOTAL),
      .INDEX_W(FW),
      .RECHECK(1)
  ) u_lb_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .request   (rs_ans_lb),
      .take      (lb_rd_grant),
      .load      (),
      .load_index(),
      .pick_valid(lb_pick_valid),
      .pick_index(lb_pick_idx)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign lb_rd_idx = rs_wait_q[lb_pick_idx];

  // Next state of every entry
  always @* begin : next_state
    integer t;
    integer p;
    reg retired;
    for (t = 0; t < TOTAL; t = t + 1) begin
      rs_state_next[t*3+:3] = rs_state_q[t*3+:3];
      retired = 1'b0;
      for (p = 0; p < RETIRES; p = p + 1) begin
        retired = retired || (retire_valid[p] && (retire_idx[p*EW+:EW] == rs_wait_q[t]));
      end
      case (rs_state_q[t*3+:3])
        ST_FREE: begin
          if (alloc_valid && (alloc_flat == t[FW-1:0])) begin
            rs_state_next[t*3+:3] = ST_LOOKUP;
          end
        end
        ST_LOOKUP: begin
          if (s2_valid_q && (s2_flat_q == t[FW-1:0])) begin
            rs_state_next[t*3+:3] = s2_state;
          end
        end
        ST_WAIT_RETIRE: begin
          if (retired) begin
            rs_state_next[t*3+:3] = ST_DIE;
          end
        end
        ST_WAIT_WD: begin
          if (wd_event_valid && (wd_event_idx == rs_wait_q[t])) begin
            rs_state_next[t*3+:3] = wd_event_given ? ST_ANS_I : ST_ANS_LB;
          end
        end
        ST_DIE: begin
          if (die_take && (die_pick_idx == t[FW-1:0])) begin
            rs_state_next[t*3+:3] = ST_SENT;
          end
        end
        ST_SENT: begin
          if ((rsp_push && (rsp_flat == t[FW-1:0])) || (dat_take && (dat_flat == t[FW-1:0]))) begin
            rs_state_next[t*3+:3] = ST_FREE;
          end
        end
        ST_ANS_I: begin
          if (ans_i_take && (ans_i_pick_idx == t[FW-1:0])) begin
            rs_state_next[t*3+:3] = ST_FREE;
          end
        end
        default: begin
          if (lb_rd_grant && (lb_pick_idx == t[FW-1:0])) begin
            rs_state_next[t*3+:3] = ST_FREE;
          end else if (lb_rd_grant && (lb_rd_idx == rs_wait_q[t])) begin
            // The buffer has given its data away, so a snoop still waiting on it leaves without
            // take. Its stale pick in the next cycle is harmless because the read in flight
            // blocks another, and the picker replaces it.
            rs_state_next[t*3+:3] = ST_ANS_I;
          end
        end
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_state_q <= {(TOTAL * 3) {1'b0}};
    end else begin
      rs_state_q <= rs_state_next;
    end
  end

endmodule
