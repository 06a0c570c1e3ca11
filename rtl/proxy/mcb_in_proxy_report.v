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
    output reg                        err_valid,
    output reg  [                3:0] err_kind,
    output reg  [               47:0] err_addr,
    output reg  [                9:0] err_id,
    output reg  [                1:0] err_link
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

  // First stage of the error report
  reg               err_pending_q;
  reg  [       3:0] err_kind_q;
  reg  [      47:0] err_addr_q;
  reg  [       9:0] err_id_q;
  reg  [       1:0] err_link_q;
  reg               err_use_line_q;
  reg  [IndexW-1:0] err_entry_q;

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

  // Error reports, one per cycle by fixed priority. The entry line of an error is read a cycle
  // later through the free's line port, and the free waits that cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_pending_q  <= 1'b0;
      err_kind_q     <= MCB_ERR_NONE;
      err_addr_q     <= 48'd0;
      err_id_q       <= 10'd0;
      err_link_q     <= 2'd0;
      err_use_line_q <= 1'b0;
      err_entry_q    <= {IndexW{1'b0}};
    end else begin
      err_pending_q  <= 1'b0;
      err_use_line_q <= 1'b0;
      if (lrx_ack_valid && ack_unknown) begin
        err_pending_q <= 1'b1;
        err_kind_q    <= MCB_ERR_PROTOCOL;
        err_addr_q    <= 48'd0;
        err_id_q      <= ack_txnid;
        err_link_q    <= lrx_ack_link;
      end else if (s0_new && !s0_op_good) begin
        err_pending_q <= 1'b1;
        err_kind_q    <= MCB_ERR_PROTOCOL;
        err_addr_q    <= {s0_line, 6'd0};
        err_id_q      <= s0_txnid;
        err_link_q    <= lrx_req_link;
      end else if (home_dat_take && !home_dat_ok) begin
        err_pending_q <= 1'b1;
        err_kind_q    <= MCB_ERR_PROTOCOL;
        err_addr_q    <= 48'd0;
        err_id_q      <= prx_dat_in_txnid;
        err_link_q    <= 2'd0;
      end else if (prx_rsp_in_valid && !home_rsp_own_ok && !home_rsp_victim_ok) begin
        err_pending_q <= 1'b1;
        err_kind_q    <= MCB_ERR_PROTOCOL;
        err_addr_q    <= 48'd0;
        err_id_q      <= prx_rsp_in_txnid;
        err_link_q    <= 2'd0;
      end else if (home_dat_take && home_dat_ok && home_dat_dirty_shared) begin
        err_pending_q  <= 1'b1;
        err_kind_q     <= MCB_ERR_DIRTY_SHARED;
        err_id_q       <= prx_dat_in_txnid;
        err_link_q     <= ent_link[2*home_dat_entry+:2];
        err_use_line_q <= 1'b1;
        err_entry_q    <= home_dat_entry;
      end else if ((se_done_valid && !done_expected) || (se_wb_take_valid && !take_ok)) begin
        err_pending_q <= 1'b1;
        err_kind_q    <= MCB_ERR_PROTOCOL;
        err_addr_q    <= 48'd0;
        err_id_q      <= se_done_valid ? {3'd0, se_done_entry} : {3'd0, se_wb_take_entry};
        err_link_q    <= 2'd0;
      end
    end
  end

  // Fill in the entry line
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid <= 1'b0;
      err_kind  <= MCB_ERR_NONE;
      err_addr  <= 48'd0;
      err_id    <= 10'd0;
      err_link  <= 2'd0;
    end else begin
      err_valid <= err_pending_q;
      if (err_pending_q) begin
        err_kind <= err_kind_q;
        err_addr <= err_use_line_q ? {line_read, 6'd0} : err_addr_q;
        err_id   <= err_id_q;
        err_link <= err_link_q;
      end
    end
  end

  // Shared proxy functions
  `include "mcb_in_proxy_func.vh"

endmodule
