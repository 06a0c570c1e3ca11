// Remote-sharer filter with input slots

module mcb_filter_top #(
    parameter integer SETS = 4096,
    parameter integer WAYS = 16,
    parameter integer PRESENCE_W = 1,
    parameter integer TAGS = 256
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    flt_req_valid,
    output wire                    flt_req_ready,
    input  wire [             1:0] flt_req_op,
    input  wire [            47:0] flt_req_addr,
    input  wire [             7:0] flt_req_tag,
    input  wire [  PRESENCE_W-1:0] flt_req_set_mask,
    input  wire [  PRESENCE_W-1:0] flt_req_clear_mask,
    input  wire                    flt_req_u_write,
    input  wire                    flt_req_u_value,
    input  wire                    flt_req_mark,
    input  wire                    flt_req_unmark,
    output wire                    flt_check_valid,
    output wire [$clog2(SETS)-1:0] flt_check_set,
    output wire [             7:0] flt_check_tag,
    input  wire                    prx_victim_block,
    output wire                    flt_rsp_valid,
    output wire [             7:0] flt_rsp_tag,
    output wire [             1:0] flt_rsp_status,
    output wire [  PRESENCE_W-1:0] flt_rsp_presence,
    output wire                    flt_rsp_u,
    output wire [            47:0] flt_rsp_victim_addr,
    output wire [  PRESENCE_W-1:0] flt_rsp_victim_presence,
    output wire                    flt_rsp_victim_u,
    input  wire                    flt_free_valid,
    input  wire [             7:0] flt_free_tag,
    input  wire                    se_lk_valid,
    input  wire [            47:0] se_lk_addr,
    output wire                    flt_lk_hit,
    output wire [  PRESENCE_W-1:0] flt_lk_presence,
    output wire                    flt_lk_u,
    output wire                    flt_lk_victim,
    output wire                    flt_lk_pause,
    input  wire                    se_up_valid,
    output wire                    se_up_ready,
    input  wire [            47:0] se_up_addr,
    input  wire [  PRESENCE_W-1:0] se_up_clear_mask,
    input  wire [  PRESENCE_W-1:0] se_up_set_mask,
    input  wire                    se_up_u_write,
    input  wire                    se_up_u_value,
    input  wire                    drop_valid,
    input  wire [             1:0] drop_link
);

  // Shared include files define more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "mcb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ReqW = 2 + 48 + 8 + 2 * PRESENCE_W + 4;
  localparam integer UpW = 48 + 2 * PRESENCE_W + 2;

  // Requests behind the slots
  wire                  req_valid;
  wire                  req_ready;
  wire [           1:0] req_op;
  wire [          47:0] req_addr;
  wire [           7:0] req_tag;
  wire [PRESENCE_W-1:0] req_set_mask;
  wire [PRESENCE_W-1:0] req_clear_mask;
  wire                  req_u_write;
  wire                  req_u_value;
  wire                  req_mark;
  wire                  req_unmark;
  wire                  up_valid;
  wire                  up_ready;
  wire [          47:0] up_addr;
  wire [PRESENCE_W-1:0] up_clear_mask;
  wire [PRESENCE_W-1:0] up_set_mask;
  wire                  up_u_write;
  wire                  up_u_value;

  // Proxy operations. None is taken while a snoop-engine update waits in its slot, because the
  // snoop engine has retired that update's entry and the proxy can act on the line next.
  mcb_slot #(
      .WIDTH(ReqW)
  ) u_req_slot (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(flt_req_valid),
      .in_hold(!se_up_ready),
      .in_ready(flt_req_ready),
      .in_data({
        flt_req_op,
        flt_req_addr,
        flt_req_tag,
        flt_req_set_mask,
        flt_req_clear_mask,
        flt_req_u_write,
        flt_req_u_value,
        flt_req_mark,
        flt_req_unmark
      }),
      .out_valid(req_valid),
      .out_ready(req_ready),
      .out_data({
        req_op,
        req_addr,
        req_tag,
        req_set_mask,
        req_clear_mask,
        req_u_write,
        req_u_value,
        req_mark,
        req_unmark
      })
  );

  // Snoop-engine updates
  mcb_slot #(
      .WIDTH(UpW)
  ) u_up_slot (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (se_up_valid),
      .in_hold  (1'b0),
      .in_ready (se_up_ready),
      .in_data  ({se_up_addr, se_up_clear_mask, se_up_set_mask, se_up_u_write, se_up_u_value}),
      .out_valid(up_valid),
      .out_ready(up_ready),
      .out_data ({up_addr, up_clear_mask, up_set_mask, up_u_write, up_u_value})
  );

  mcb_filter #(
      .SETS      (SETS),
      .WAYS      (WAYS),
      .PRESENCE_W(PRESENCE_W),
      .TAGS      (TAGS)
  ) u_filter (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .flt_req_valid          (req_valid),
      .flt_req_ready          (req_ready),
      .flt_req_op             (req_op),
      .flt_req_addr           (req_addr),
      .flt_req_tag            (req_tag),
      .flt_req_set_mask       (req_set_mask),
      .flt_req_clear_mask     (req_clear_mask),
      .flt_req_u_write        (req_u_write),
      .flt_req_u_value        (req_u_value),
      .flt_req_mark           (req_mark),
      .flt_req_unmark         (req_unmark),
      .flt_check_valid        (flt_check_valid),
      .flt_check_set          (flt_check_set),
      .flt_check_tag          (flt_check_tag),
      .prx_victim_block       (prx_victim_block),
      .flt_rsp_valid          (flt_rsp_valid),
      .flt_rsp_tag            (flt_rsp_tag),
      .flt_rsp_status         (flt_rsp_status),
      .flt_rsp_presence       (flt_rsp_presence),
      .flt_rsp_u              (flt_rsp_u),
      .flt_rsp_victim_addr    (flt_rsp_victim_addr),
      .flt_rsp_victim_presence(flt_rsp_victim_presence),
      .flt_rsp_victim_u       (flt_rsp_victim_u),
      .flt_free_valid         (flt_free_valid),
      .flt_free_tag           (flt_free_tag),
      .se_lk_valid            (se_lk_valid),
      .se_lk_addr             (se_lk_addr),
      .flt_lk_hit             (flt_lk_hit),
      .flt_lk_presence        (flt_lk_presence),
      .flt_lk_u               (flt_lk_u),
      .flt_lk_victim          (flt_lk_victim),
      .flt_lk_pause           (flt_lk_pause),
      .se_up_valid            (up_valid),
      .se_up_ready            (up_ready),
      .se_up_addr             (up_addr),
      .se_up_clear_mask       (up_clear_mask),
      .se_up_set_mask         (up_set_mask),
      .se_up_u_write          (up_u_write),
      .se_up_u_value          (up_u_value),
      .drop_valid             (drop_valid),
      .drop_link              (drop_link)
  );

endmodule
