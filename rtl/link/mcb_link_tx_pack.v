// Link transmit class arbiter and slot packer

module mcb_link_tx_pack #(
    parameter integer SEQ_W = 8
) (
    input wire clk,
    input wire rst_n,

    // Class queue heads
    input  wire         req_head_valid,
    input  wire [127:0] req_head_hdr,
    input  wire [511:0] req_head_data,
    input  wire         req_credit_ok,
    output wire         req_take,
    input  wire         snp_head_valid,
    input  wire [127:0] snp_head_hdr,
    input  wire         snp_credit_ok,
    input  wire         snp_rsp_clear,
    input  wire         snp_rsp_last,
    output wire         snp_take,
    input  wire         rsp_head_valid,
    input  wire [127:0] rsp_head_hdr,
    input  wire         rsp_credit_ok,
    output wire         rsp_take,
    input  wire         dat_head_valid,
    input  wire [127:0] dat_head_hdr,
    input  wire [511:0] dat_head_data,
    input  wire         dat_credit_ok,
    output wire         dat_take,

    // Credits freed by the own receiver
    input  wire [7:0] rx_return_req,
    input  wire [7:0] rx_return_snp,
    input  wire [7:0] rx_return_rsp,
    input  wire [7:0] rx_return_dat,
    output wire       tx_return_take,
    output wire [2:0] tx_return_req,
    output wire [2:0] tx_return_snp,
    output wire [2:0] tx_return_rsp,
    output wire [2:0] tx_return_dat,

    // Sequence allocation
    input  wire             build_enable,
    input  wire [SEQ_W-1:0] seq_next,
    input  wire             squash,
    output wire             seq_alloc,

    // Replay buffer write, stage 2
    output wire             store_valid,
    output wire [SEQ_W-1:0] store_seq,
    output wire [    555:0] store_data,

    // New sequenced flit, stage 2 register
    output wire             flit_send_s2,
    output wire [SEQ_W-1:0] flit_seq_s2,
    output wire [     11:0] flit_credit_s2,
    output wire [    511:0] flit_slots_s2,
    output wire [     31:0] flit_part_s2
);

  // Only part of the shared table is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "mcb_flit.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SlotW = MCB_SLOT_W;
  localparam integer Slots = MCB_SLOTS;
  localparam integer LineW = MCB_SLOTS * MCB_SLOT_W;
  localparam integer CreditW = MCB_CREDIT_W;
  localparam integer ReturnW = 8;
  localparam [ReturnW-1:0] ReturnMax = 7;

  // Hold the line in progress. Fill bits mark its leftover slots in the next flit, and its data is
  // kept rotated so that every chunk already sits on its slot.
  reg  [    Slots-1:0] line_fill_q;
  reg  [    LineW-1:0] line_data_q;

  // Stage 1 registers
  reg                  flit_valid_s1;
  reg                  flit_send_s1;
  reg  [    SEQ_W-1:0] flit_seq_s1;
  reg  [  CreditW-1:0] return_req_s1;
  reg  [  CreditW-1:0] return_snp_s1;
  reg  [  CreditW-1:0] return_rsp_s1;
  reg  [  CreditW-1:0] return_dat_s1;
  reg  [    Slots-1:0] data_sel_s1;
  reg  [    Slots-1:0] req_sel_s1;
  reg  [    Slots-1:0] snp_sel_s1;
  reg  [    Slots-1:0] rsp_sel_s1;
  reg  [    Slots-1:0] dat_sel_s1;
  reg  [    SlotW-1:0] req_hdr_s1;
  reg  [    SlotW-1:0] snp_hdr_s1;
  reg  [    SlotW-1:0] rsp_hdr_s1;
  reg  [    SlotW-1:0] dat_hdr_s1;
  reg  [    LineW-1:0] data_s1;

  // Stage 2 registers
  reg                  flit_send_s2_q;
  reg  [    SEQ_W-1:0] flit_seq_s2_q;
  reg  [4*CreditW-1:0] flit_credit_s2_q;
  reg  [    LineW-1:0] flit_slots_s2_q;
  reg  [         31:0] flit_part_s2_q;

  // Candidates with a message and a credit
  wire                 req_is_line;
  wire                 req_single_want;
  wire                 req_line_want;
  wire                 snp_want;
  wire                 rsp_want;
  wire                 dat_line_want;

  assign req_is_line = req_head_hdr[MCB_HDR_OP_LSB+:MCB_LOP_W] == MCB_LOP_WRITE_BACK;
  assign req_single_want = req_head_valid && req_credit_ok && !req_is_line;
  assign req_line_want = req_head_valid && req_credit_ok && req_is_line;
  assign snp_want = snp_head_valid && snp_credit_ok;
  assign rsp_want = rsp_head_valid && rsp_credit_ok;
  assign dat_line_want = dat_head_valid && dat_credit_ok;

  // Place single-slot headers after the leftover data, one per class
  wire [Slots-1:0] fill_snp_next;
  wire [Slots-1:0] fill_rsp_next;
  wire [Slots-1:0] fill_req_next;
  wire [Slots-1:0] fill_line_next;
  wire [Slots-1:0] fill_snp;
  wire [Slots-1:0] fill_rsp;
  wire [Slots-1:0] fill_req;
  wire             snp_place;
  wire             rsp_place;
  wire             req_single_place;
  wire [Slots-1:0] snp_slot;
  wire [Slots-1:0] rsp_slot;
  wire [Slots-1:0] req_single_slot;

  // Hold a snoop until its last earlier RSP message goes in the same or an earlier flit
  // With one RSP message left, the snoop goes only if that RSP also fits behind it here.
  wire             snp_order_ok;

  assign snp_order_ok = snp_rsp_clear || (snp_rsp_last && rsp_want && !line_fill_q[Slots-2]);

  assign fill_snp_next = {line_fill_q[Slots-2:0], 1'b1};
  assign snp_place = build_enable && snp_want && snp_order_ok && !line_fill_q[Slots-1];
  assign snp_slot = snp_place ? (fill_snp_next & ~line_fill_q) : {Slots{1'b0}};
  assign fill_snp = snp_place ? fill_snp_next : line_fill_q;

  assign fill_rsp_next = {fill_snp[Slots-2:0], 1'b1};
  assign rsp_place = build_enable && rsp_want && !fill_snp[Slots-1];
  assign rsp_slot = rsp_place ? (fill_rsp_next & ~fill_snp) : {Slots{1'b0}};
  assign fill_rsp = rsp_place ? fill_rsp_next : fill_snp;

  assign fill_req_next = {fill_rsp[Slots-2:0], 1'b1};
  assign req_single_place = build_enable && req_single_want && !fill_rsp[Slots-1];
  assign req_single_slot = req_single_place ? (fill_req_next & ~fill_rsp) : {Slots{1'b0}};
  assign fill_req = req_single_place ? fill_req_next : fill_rsp;

  // Start at most one line, last in the flit, alternating REQ and DAT
  wire             line_room;
  wire [      1:0] line_request;
  wire [      1:0] line_grant;
  wire             line_place;
  wire [Slots-1:0] line_hdr_slot;

  assign line_room = build_enable && !fill_req[Slots-1];
  assign line_request = {dat_line_want, req_line_want} & {2{line_room}};
  assign line_place = |line_grant;
  assign fill_line_next = {fill_req[Slots-2:0], 1'b1};
  assign line_hdr_slot = line_place ? (fill_line_next & ~fill_req) : {Slots{1'b0}};

  mcb_rr_arb #(
      .N(2)
  ) u_line_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (line_request),
      .advance(line_place),
      .grant  (line_grant)
  );

  // Rotate the new line so that data chunk j sits on slot (header + 1 + j) mod 4
  wire [LineW-1:0] line_source;
  wire [LineW-1:0] line_rotated;

  assign line_source = line_grant[1] ? dat_head_data : req_head_data;

  genvar slot;
  generate
    for (slot = 0; slot < Slots; slot = slot + 1) begin : g_rotate
      assign line_rotated[slot*SlotW+:SlotW] =
          ({SlotW{line_hdr_slot[0]}} & line_source[((slot+3)%Slots)*SlotW+:SlotW]) |
          ({SlotW{line_hdr_slot[1]}} & line_source[((slot+2)%Slots)*SlotW+:SlotW]) |
          ({SlotW{line_hdr_slot[2]}} & line_source[((slot+1)%Slots)*SlotW+:SlotW]) |
          ({SlotW{line_hdr_slot[3]}} & line_source[slot*SlotW+:SlotW]);
    end
  endgenerate

  // Take up to seven returns per class
  // Subtract the amounts reported from stage 1, because the receiver removes them at the next edge.
  wire [CreditW-1:0] return_req_now;
  wire [CreditW-1:0] return_snp_now;
  wire [CreditW-1:0] return_rsp_now;
  wire [CreditW-1:0] return_dat_now;

  assign return_req_now = return_amount(build_enable, rx_return_req, return_req_s1);
  assign return_snp_now = return_amount(build_enable, rx_return_snp, return_snp_s1);
  assign return_rsp_now = return_amount(build_enable, rx_return_rsp, return_rsp_s1);
  assign return_dat_now = return_amount(build_enable, rx_return_dat, return_dat_s1);

  function [CreditW-1:0] return_amount;
    input enable;
    input [ReturnW-1:0] pending;
    input [CreditW-1:0] reported;
    reg [ReturnW:0] left;
    begin
      left = {1'b0, pending} - {{(ReturnW + 1 - CreditW) {1'b0}}, reported};
      if (!enable || left[ReturnW]) begin
        return_amount = {CreditW{1'b0}};
      end else if (left[ReturnW-1:0] > ReturnMax) begin
        return_amount = ReturnMax[CreditW-1:0];
      end else begin
        return_amount = left[CreditW-1:0];
      end
    end
  endfunction

  // Sequence a flit that carries a slot or a credit return
  wire any_slot;
  wire any_return;
  wire flit_build;

  assign req_take = req_single_place || (line_place && line_grant[0]);
  assign snp_take = snp_place;
  assign rsp_take = rsp_place;
  assign dat_take = line_place && line_grant[1];
  assign any_slot = (|line_fill_q) || snp_place || rsp_place || req_take || dat_take;
  assign any_return = (|return_req_now) || (|return_snp_now) || (|return_rsp_now) ||
      (|return_dat_now);
  assign flit_build = build_enable && (any_slot || any_return);
  assign seq_alloc = flit_build;

  // Stage 1 control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flit_valid_s1 <= 1'b0;
      flit_send_s1 <= 1'b0;
      flit_seq_s1 <= {SEQ_W{1'b0}};
      return_req_s1 <= {CreditW{1'b0}};
      return_snp_s1 <= {CreditW{1'b0}};
      return_rsp_s1 <= {CreditW{1'b0}};
      return_dat_s1 <= {CreditW{1'b0}};
      data_sel_s1 <= {Slots{1'b0}};
      req_sel_s1 <= {Slots{1'b0}};
      snp_sel_s1 <= {Slots{1'b0}};
      rsp_sel_s1 <= {Slots{1'b0}};
      dat_sel_s1 <= {Slots{1'b0}};
      line_fill_q <= {Slots{1'b0}};
    end else begin
      flit_valid_s1 <= flit_build;
      flit_send_s1  <= flit_build && !squash;
      if (flit_build) begin
        flit_seq_s1 <= seq_next;
      end
      return_req_s1 <= return_req_now;
      return_snp_s1 <= return_snp_now;
      return_rsp_s1 <= return_rsp_now;
      return_dat_s1 <= return_dat_now;
      data_sel_s1 <= flit_build ? (line_fill_q | (line_place ? ~fill_line_next : {Slots{1'b0}})) :
          {Slots{1'b0}};
      req_sel_s1 <= req_single_slot | (line_grant[0] ? line_hdr_slot : {Slots{1'b0}});
      snp_sel_s1 <= snp_slot;
      rsp_sel_s1 <= rsp_slot;
      dat_sel_s1 <= line_grant[1] ? line_hdr_slot : {Slots{1'b0}};
      if (flit_build) begin
        line_fill_q <= line_place ? fill_line_next : {Slots{1'b0}};
      end
    end
  end

  // Stage 1 data
  integer chunk;
  always @(posedge clk) begin
    if (req_take) begin
      req_hdr_s1 <= req_head_hdr;
    end
    if (snp_take) begin
      snp_hdr_s1 <= snp_head_hdr;
    end
    if (rsp_take) begin
      rsp_hdr_s1 <= rsp_head_hdr;
    end
    if (dat_take) begin
      dat_hdr_s1 <= dat_head_hdr;
    end
    if (line_place) begin
      line_data_q <= line_rotated;
    end
    if (flit_build) begin
      for (chunk = 0; chunk < Slots; chunk = chunk + 1) begin
        data_s1[chunk*SlotW+:SlotW] <= line_fill_q[chunk] ? line_data_q[chunk*SlotW+:SlotW] :
            line_rotated[chunk*SlotW+:SlotW];
      end
    end
  end

  assign tx_return_take = (|return_req_s1) || (|return_snp_s1) || (|return_rsp_s1) ||
      (|return_dat_s1);
  assign tx_return_req = return_req_s1;
  assign tx_return_snp = return_snp_s1;
  assign tx_return_rsp = return_rsp_s1;
  assign tx_return_dat = return_dat_s1;

  // Select each slot from line data or one class header
  wire [    LineW-1:0] slots_s2;
  wire [         31:0] part_s2;
  wire [4*CreditW-1:0] credit_s1;

  generate
    for (slot = 0; slot < Slots; slot = slot + 1) begin : g_slot
      assign slots_s2[slot*SlotW+:SlotW] =
          ({SlotW{data_sel_s1[slot]}} & data_s1[slot*SlotW+:SlotW]) |
          ({SlotW{req_sel_s1[slot]}} & req_hdr_s1) |
          ({SlotW{snp_sel_s1[slot]}} & snp_hdr_s1) |
          ({SlotW{rsp_sel_s1[slot]}} & rsp_hdr_s1) |
          ({SlotW{dat_sel_s1[slot]}} & dat_hdr_s1);
    end
  endgenerate

  // Fold the slot part of the CRC
  mcb_crc32_slots u_crc_slots (
      .slots(slots_s2),
      .part (part_s2)
  );

  assign credit_s1   = {return_dat_s1, return_rsp_s1, return_snp_s1, return_req_s1};

  // Store every sequenced flit, sent or squashed
  assign store_valid = flit_valid_s1;
  assign store_seq   = flit_seq_s1;
  assign store_data  = {credit_s1, part_s2, slots_s2};

  // Stage 2 registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flit_send_s2_q <= 1'b0;
      flit_seq_s2_q <= {SEQ_W{1'b0}};
      flit_credit_s2_q <= {(4 * CreditW) {1'b0}};
    end else begin
      flit_send_s2_q <= flit_send_s1 && !squash;
      if (flit_valid_s1) begin
        flit_seq_s2_q <= flit_seq_s1;
        flit_credit_s2_q <= credit_s1;
      end
    end
  end

  always @(posedge clk) begin
    if (flit_valid_s1) begin
      flit_slots_s2_q <= slots_s2;
      flit_part_s2_q  <= part_s2;
    end
  end

  assign flit_send_s2 = flit_send_s2_q;
  assign flit_seq_s2 = flit_seq_s2_q;
  assign flit_credit_s2 = flit_credit_s2_q;
  assign flit_slots_s2 = flit_slots_s2_q;
  assign flit_part_s2 = flit_part_s2_q;

endmodule
