// Inbound proxy errors, credits and WriteBack completions

module mcb_in_proxy_report #(
    parameter integer NUM_LINKS = 1,
    parameter integer ENTRIES = 128
) (
    input  wire                       clk,
    input  wire                       rst_n,
    // Unknown CompAck
    input  wire                       lrx_ack_valid,
    input  wire                       ack_unknown,
    input  wire [                9:0] ack_txnid,
    input  wire [                1:0] lrx_ack_link,
    // Bad request opcode
    input  wire                       s0_new,
    input  wire                       s0_op_good,
    input  wire [               41:0] s0_line,
    input  wire [                9:0] s0_txnid,
    input  wire [                1:0] lrx_req_link,
    // Local home responses
    input  wire                       home_dat_take,
    input  wire                       home_dat_ok,
    input  wire                       home_dat_dirty_shared,
    input  wire [$clog2(ENTRIES)-1:0] home_dat_entry,
    input  wire [                9:0] prx_dat_in_txnid,
    input  wire                       prx_rsp_in_valid,
    input  wire [                9:0] prx_rsp_in_txnid,
    input  wire                       home_rsp_own_ok,
    input  wire                       home_rsp_victim_ok,
    input  wire [$clog2(ENTRIES)-1:0] home_rsp_entry,
    // Snoop engine
    input  wire                       se_done_valid,
    input  wire                       done_expected,
    input  wire [                6:0] se_done_entry,
    input  wire                       se_wb_take_valid,
    input  wire                       take_ok,
    input  wire [                6:0] se_wb_take_entry,
    input  wire [$clog2(ENTRIES)-1:0] done_entry,
    // Entry free
    input  wire                       free_done,
    input  wire [$clog2(ENTRIES)-1:0] free_index,
    // Entry line read, shared by the free and the error report
    output wire                       line_read_err,
    output wire [$clog2(ENTRIES)-1:0] line_read_err_index,
    input  wire [               41:0] line_read,
    // Entry fields
    input  wire [      ENTRIES*2-1:0] ent_link,
    input  wire [     ENTRIES*42-1:0] ent_victim_line,
    input  wire [        ENTRIES-1:0] ent_wb,
    input  wire [        ENTRIES-1:0] ent_active,
    // Outputs
    output reg  [      NUM_LINKS-1:0] req_credit_free,
    output reg                        prx_wb_done_valid,
    output reg  [               47:0] prx_wb_done_addr,
    output reg                        prx_busy_end_valid,
    output reg  [               47:0] prx_busy_end_addr,
    output reg  [                5:0] err_valid,
    output wire [               23:0] err_kind,
    output wire [              287:0] err_addr,
    output wire [               59:0] err_id,
    output wire [               11:0] err_link
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mcb_defs.vh"
  `include "mcb_csr_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LineW = MCB_LINE_ADDR_W;
  localparam integer IndexW = $clog2(ENTRIES);
  // One presence bit per link, so a credit bit is a presence bit
  localparam integer PRESENCE_W = NUM_LINKS;

  wire [IndexW-1:0] victim_index;
  wire [ LineW-1:0] victim_line;

  // First stage of the error reports
  reg  [       5:0] err_pending_q;
  reg  [ LineW-1:0] err_req_line_q;
  reg  [      59:0] err_id_q;
  reg  [       5:0] err_link_q;
  reg               err_use_line_q;
  reg  [IndexW-1:0] err_entry_q;

  // Second stage, with the entry line of a DIRTY_SHARED report
  reg  [ LineW-1:0] err_req_line;
  reg  [ LineW-1:0] err_dat_line;
  reg               err_dat_dirty;
  reg  [      59:0] err_id_out;
  reg  [       5:0] err_link_out;

  assign line_read_err = err_use_line_q;
  assign line_read_err_index = err_entry_q;

  // A back-invalidation end holds off the local-home Comp, so its victim and a Comp's victim
  // share one read
  assign victim_index = done_expected ? done_entry : home_rsp_entry;
  assign victim_line = ent_victim_line[LineW*victim_index+:LineW];

  // Credits and WriteBack completions
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_credit_free   <= {NUM_LINKS{1'b0}};
      prx_wb_done_valid <= 1'b0;
      prx_wb_done_addr  <= 48'd0;
    end else begin
      req_credit_free   <= free_done ? link_bit(ent_link[2*free_index+:2]) : {NUM_LINKS{1'b0}};
      prx_wb_done_valid <= 1'b0;
      if (prx_rsp_in_valid && home_rsp_victim_ok) begin
        prx_wb_done_valid <= 1'b1;
        prx_wb_done_addr  <= {victim_line, 6'd0};
      end else if (free_done && ent_wb[free_index] && ent_active[free_index]) begin
        prx_wb_done_valid <= 1'b1;
        prx_wb_done_addr  <= {line_read, 6'd0};
      end
    end
  end

  // Announce the end of each back-invalidation, for the local snoops held on its line
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prx_busy_end_valid <= 1'b0;
      prx_busy_end_addr  <= 48'd0;
    end else begin
      prx_busy_end_valid <= done_expected;
      if (done_expected) begin
        prx_busy_end_addr <= {victim_line, 6'd0};
      end
    end
  end

  // Error reports, one slot for each that can arise in a cycle: unknown CompAck (0), bad request
  // opcode (1), local-home CompData (2), local-home Comp (3), snoop-engine end (4) and WriteBack
  // take (5). The entry line of a DIRTY_SHARED report is read a cycle later through the free's line
  // port, and the free waits that cycle.
  wire dat_bad = home_dat_take && !home_dat_ok;
  wire dat_dirty = home_dat_take && home_dat_ok && home_dat_dirty_shared;
  wire rsp_bad = prx_rsp_in_valid && !home_rsp_own_ok && !home_rsp_victim_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_pending_q  <= 6'd0;
      err_req_line_q <= {LineW{1'b0}};
      err_id_q       <= 60'd0;
      err_link_q     <= 6'd0;
      err_use_line_q <= 1'b0;
      err_entry_q    <= {IndexW{1'b0}};
    end else begin
      err_pending_q <= {
        se_wb_take_valid && !take_ok,
        se_done_valid && !done_expected,
        rsp_bad,
        dat_bad || dat_dirty,
        s0_new && !s0_op_good,
        lrx_ack_valid && ack_unknown
      };
      err_use_line_q <= dat_dirty;
      if (lrx_ack_valid && ack_unknown) begin
        err_id_q[9:0]   <= ack_txnid;
        err_link_q[1:0] <= lrx_ack_link;
      end
      if (s0_new && !s0_op_good) begin
        err_req_line_q   <= s0_line;
        err_id_q[19:10]  <= s0_txnid;
        err_link_q[3:2]  <= lrx_req_link;
      end
      if (dat_bad || dat_dirty) begin
        err_id_q[29:20] <= prx_dat_in_txnid;
        err_link_q[5:4] <= dat_dirty ? ent_link[2*home_dat_entry+:2] : 2'd0;
        err_entry_q     <= home_dat_entry;
      end
      if (rsp_bad) begin
        err_id_q[39:30] <= prx_rsp_in_txnid;
      end
      if (se_done_valid && !done_expected) begin
        err_id_q[49:40] <= {3'd0, se_done_entry};
      end
      if (se_wb_take_valid && !take_ok) begin
        err_id_q[59:50] <= {3'd0, se_wb_take_entry};
      end
    end
  end

  // Fill in the entry line
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid     <= 6'd0;
      err_req_line  <= {LineW{1'b0}};
      err_dat_line  <= {LineW{1'b0}};
      err_dat_dirty <= 1'b0;
      err_id_out    <= 60'd0;
      err_link_out  <= 6'd0;
    end else begin
      err_valid     <= err_pending_q;
      err_dat_dirty <= err_use_line_q;
      if (err_pending_q != 6'd0) begin
        err_req_line <= err_req_line_q;
        err_dat_line <= err_use_line_q ? line_read : {LineW{1'b0}};
        err_id_out   <= err_id_q;
        err_link_out <= err_link_q;
      end
    end
  end

  assign err_kind = {
    {3{MCB_ERR_PROTOCOL}}, err_dat_dirty ? MCB_ERR_DIRTY_SHARED : MCB_ERR_PROTOCOL, {2{MCB_ERR_PROTOCOL}}
  };
  assign err_addr = {144'd0, err_dat_line, 6'd0, err_req_line, 6'd0, 48'd0};
  assign err_id = err_id_out;
  assign err_link = {6'd0, err_link_out};

  // Shared proxy functions
  `include "mcb_in_proxy_func.vh"

endmodule
