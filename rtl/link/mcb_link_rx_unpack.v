// Link receive slot unpacker

module mcb_link_rx_unpack (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [511:0] slots_s1,
    input  wire [511:0] slots_s2,
    input  wire         accept_s2,
    output reg          malformed_s2,
    output wire         req_line_valid_s2,
    output wire         req_new_valid_s2,
    output reg  [127:0] req_new_hdr_s2,
    output wire         snp_valid_s2,
    output reg  [127:0] snp_hdr_s2,
    output wire         rsp_valid_s2,
    output reg  [127:0] rsp_hdr_s2,
    output wire         dat_valid_s2,
    output wire [127:0] line_hdr_s2,
    output reg  [511:0] line_data_s2,
    output reg  [  2:0] drop_req_s3,
    output reg  [  2:0] drop_snp_s3,
    output reg  [  2:0] drop_rsp_s3,
    output reg  [  2:0] drop_dat_s3
);

  // Only the flit layout and link opcodes are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "mcb_flit.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SlotW = MCB_SLOT_W;
  localparam integer Slots = MCB_SLOTS;
  localparam integer RemainW = 3;
  localparam integer DropW = 3;
  localparam integer ClassLsb = MCB_HDR_OP_LSB + MCB_LOP_W - MCB_CLASS_W;

  // Slot opcode classes
  reg [Slots-1:0] slot_nop_s1;
  reg [Slots-1:0] slot_req_s1;
  reg [Slots-1:0] slot_wb_s1;
  reg [Slots-1:0] slot_snp_s1;
  reg [Slots-1:0] slot_rsp_s1;
  reg [Slots-1:0] slot_dat_s1;
  reg [Slots-1:0] slot_bad_s1;
  reg [Slots-1:0] slot_nop_s2;
  reg [Slots-1:0] slot_req_s2;
  reg [Slots-1:0] slot_wb_s2;
  reg [Slots-1:0] slot_snp_s2;
  reg [Slots-1:0] slot_rsp_s2;
  reg [Slots-1:0] slot_dat_s2;
  reg [Slots-1:0] slot_bad_s2;

  // Line in progress
  reg [RemainW-1:0] line_remain_q;
  reg line_dat_q;
  reg line_drop_q;
  reg [SlotW-1:0] line_hdr_q;
  reg [3*SlotW-1:0] line_part_q;

  // Header walk
  reg [Slots-1:0] head_s2;
  reg [Slots-1:0] msg_s2;
  reg [Slots-1:0] line_start_s2;
  reg [RemainW-1:0] line_remain_next;
  reg [SlotW-1:0] line_hdr_next;
  reg [3*SlotW-1:0] line_part_next;
  reg scan_open;
  reg [MCB_LOP_W-1:0] opcode;
  reg [SlotW-1:0] slot_value;
  reg [DropW-1:0] drop_count_s2[0:3];
  reg [MCB_CLASS_W-1:0] drop_class;
  integer decode_slot;
  integer walk_slot;
  integer select_slot;
  integer drop_slot;

  wire [SlotW-1:0] slot0_s2 = slots_s2[0*SlotW+:SlotW];
  wire [SlotW-1:0] slot1_s2 = slots_s2[1*SlotW+:SlotW];
  wire [SlotW-1:0] slot2_s2 = slots_s2[2*SlotW+:SlotW];
  wire [SlotW-1:0] slot3_s2 = slots_s2[3*SlotW+:SlotW];

  // Return whether two or more bits are set
  function several;
    input [Slots-1:0] bits;
    begin
      several = (bits[0] && (bits[1] || bits[2] || bits[3])) || (bits[1] && (bits[2] || bits[3])) ||
          (bits[2] && bits[3]);
    end
  endfunction

  // Classify each slot opcode ahead of the header walk
  always @* begin
    for (decode_slot = 0; decode_slot < Slots; decode_slot = decode_slot + 1) begin
      opcode = slots_s1[decode_slot*SlotW+MCB_HDR_OP_LSB+:MCB_LOP_W];
      slot_nop_s1[decode_slot] = 1'b0;
      slot_req_s1[decode_slot] = 1'b0;
      slot_wb_s1[decode_slot] = 1'b0;
      slot_snp_s1[decode_slot] = 1'b0;
      slot_rsp_s1[decode_slot] = 1'b0;
      slot_dat_s1[decode_slot] = 1'b0;
      slot_bad_s1[decode_slot] = 1'b0;
      case (opcode)
        MCB_LOP_NOP: slot_nop_s1[decode_slot] = 1'b1;
        MCB_LOP_READ_SHARED, MCB_LOP_READ_UNIQUE, MCB_LOP_CLEAN_UNIQUE, MCB_LOP_EVICT:
        slot_req_s1[decode_slot] = 1'b1;
        MCB_LOP_WRITE_BACK: slot_wb_s1[decode_slot] = 1'b1;
        MCB_LOP_SNP_SHARED, MCB_LOP_SNP_UNIQUE, MCB_LOP_SNP_BACK_INV:
        slot_snp_s1[decode_slot] = 1'b1;
        MCB_LOP_COMP, MCB_LOP_SNP_RESP, MCB_LOP_COMP_ACK: slot_rsp_s1[decode_slot] = 1'b1;
        MCB_LOP_COMP_DATA, MCB_LOP_SNP_RESP_DATA: slot_dat_s1[decode_slot] = 1'b1;
        default: slot_bad_s1[decode_slot] = 1'b1;
      endcase
    end
  end

  // Register the classes beside the flit
  always @(posedge clk) begin
    slot_nop_s2 <= slot_nop_s1;
    slot_req_s2 <= slot_req_s1;
    slot_wb_s2  <= slot_wb_s1;
    slot_snp_s2 <= slot_snp_s1;
    slot_rsp_s2 <= slot_rsp_s1;
    slot_dat_s2 <= slot_dat_s1;
    slot_bad_s2 <= slot_bad_s1;
  end

  // Walk the header positions after the data of the line in progress
  wire [Slots-1:0] slot_last_s2 = slot_nop_s2 | slot_wb_s2 | slot_dat_s2;

  always @* begin
    scan_open = 1'b1;
    for (walk_slot = 0; walk_slot < Slots; walk_slot = walk_slot + 1) begin
      head_s2[walk_slot] = scan_open && (walk_slot >= line_remain_q);
      if (head_s2[walk_slot] && slot_last_s2[walk_slot]) begin
        scan_open = 1'b0;
      end
    end
    msg_s2 = head_s2 & ~slot_nop_s2;
    line_start_s2 = msg_s2 & (slot_wb_s2 | slot_dat_s2);
  end

  // Split the messages by class
  wire [Slots-1:0] req_sel_s2 = msg_s2 & slot_req_s2;
  wire [Slots-1:0] snp_sel_s2 = msg_s2 & slot_snp_s2;
  wire [Slots-1:0] rsp_sel_s2 = msg_s2 & slot_rsp_s2;

  // Flag a second start of one class or an unknown opcode
  always @* begin
    malformed_s2 = |(msg_s2 & slot_bad_s2) || several(msg_s2 & (slot_req_s2 | slot_wb_s2)) ||
        several(snp_sel_s2) || several(rsp_sel_s2) || several(msg_s2 & slot_dat_s2);
  end

  // Select the single-slot message of each class
  always @* begin
    req_new_hdr_s2 = {SlotW{1'b0}};
    snp_hdr_s2 = {SlotW{1'b0}};
    rsp_hdr_s2 = {SlotW{1'b0}};
    line_hdr_next = {SlotW{1'b0}};
    for (select_slot = 0; select_slot < Slots; select_slot = select_slot + 1) begin
      slot_value = slots_s2[select_slot*SlotW+:SlotW];
      req_new_hdr_s2 = req_new_hdr_s2 | ({SlotW{req_sel_s2[select_slot]}} & slot_value);
      snp_hdr_s2 = snp_hdr_s2 | ({SlotW{snp_sel_s2[select_slot]}} & slot_value);
      rsp_hdr_s2 = rsp_hdr_s2 | ({SlotW{rsp_sel_s2[select_slot]}} & slot_value);
      line_hdr_next = line_hdr_next | ({SlotW{line_start_s2[select_slot]}} & slot_value);
    end
  end

  // Keep the data slots after a new line header
  always @* begin
    line_remain_next = {RemainW{1'b0}};
    line_part_next   = {3 * SlotW{1'b0}};
    case (1'b1)
      line_start_s2[0]: begin
        line_remain_next = 3'd1;
        line_part_next   = {slot3_s2, slot2_s2, slot1_s2};
      end
      line_start_s2[1]: begin
        line_remain_next = 3'd2;
        line_part_next   = {{SlotW{1'b0}}, slot3_s2, slot2_s2};
      end
      line_start_s2[2]: begin
        line_remain_next = 3'd3;
        line_part_next   = {{2 * SlotW{1'b0}}, slot3_s2};
      end
      line_start_s2[3]: line_remain_next = 3'd4;
      default: ;
    endcase
  end

  // Complete a line from the leading slots
  always @* begin
    case (line_remain_q)
      3'd1: line_data_s2 = {slot0_s2, line_part_q};
      3'd2: line_data_s2 = {slot1_s2, slot0_s2, line_part_q[2*SlotW-1:0]};
      3'd3: line_data_s2 = {slot2_s2, slot1_s2, slot0_s2, line_part_q[SlotW-1:0]};
      default: line_data_s2 = {slot3_s2, slot2_s2, slot1_s2, slot0_s2};
    endcase
  end

  // Drop the messages that start in a malformed flit, but keep a line that it completes
  assign req_line_valid_s2 = accept_s2 && (line_remain_q != 0) && !line_dat_q && !line_drop_q;
  assign dat_valid_s2 = accept_s2 && (line_remain_q != 0) && line_dat_q && !line_drop_q;
  assign req_new_valid_s2 = accept_s2 && !malformed_s2 && |req_sel_s2;
  assign snp_valid_s2 = accept_s2 && !malformed_s2 && |snp_sel_s2;
  assign rsp_valid_s2 = accept_s2 && !malformed_s2 && |rsp_sel_s2;
  assign line_hdr_s2 = line_hdr_q;

  // Count the dropped messages of each class by opcode[4:3]. Their credits are returned as if
  // they had been delivered, because the sender paid for them and the link stays up.
  always @* begin
    drop_count_s2[MCB_CLASS_REQ] = {DropW{1'b0}};
    drop_count_s2[MCB_CLASS_SNP] = {DropW{1'b0}};
    drop_count_s2[MCB_CLASS_RSP] = {DropW{1'b0}};
    drop_count_s2[MCB_CLASS_DAT] = {DropW{1'b0}};
    for (drop_slot = 0; drop_slot < Slots; drop_slot = drop_slot + 1) begin
      drop_class = slots_s2[drop_slot*SlotW+ClassLsb+:MCB_CLASS_W];
      if (msg_s2[drop_slot]) begin
        drop_count_s2[drop_class] = drop_count_s2[drop_class] + 1'b1;
      end
    end
  end

  // Register the dropped counts of an accepted malformed flit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_req_s3 <= {DropW{1'b0}};
      drop_snp_s3 <= {DropW{1'b0}};
      drop_rsp_s3 <= {DropW{1'b0}};
      drop_dat_s3 <= {DropW{1'b0}};
    end else if (accept_s2 && malformed_s2) begin
      drop_req_s3 <= drop_count_s2[MCB_CLASS_REQ];
      drop_snp_s3 <= drop_count_s2[MCB_CLASS_SNP];
      drop_rsp_s3 <= drop_count_s2[MCB_CLASS_RSP];
      drop_dat_s3 <= drop_count_s2[MCB_CLASS_DAT];
    end else begin
      drop_req_s3 <= {DropW{1'b0}};
      drop_snp_s3 <= {DropW{1'b0}};
      drop_rsp_s3 <= {DropW{1'b0}};
      drop_dat_s3 <= {DropW{1'b0}};
    end
  end

  // Update the line state on every accepted flit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_remain_q <= {RemainW{1'b0}};
      line_dat_q <= 1'b0;
      line_drop_q <= 1'b0;
    end else if (accept_s2) begin
      line_remain_q <= line_remain_next;
      line_dat_q <= |(line_start_s2 & slot_dat_s2);
      line_drop_q <= malformed_s2;
    end
  end

  // Keep the header and leading data of a new line
  always @(posedge clk) begin
    if (accept_s2 && (line_start_s2 != 0)) begin
      line_hdr_q  <= line_hdr_next;
      line_part_q <= line_part_next;
    end
  end

endmodule
