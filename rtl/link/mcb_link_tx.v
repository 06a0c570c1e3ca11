// Link transmitter

module mcb_link_tx #(
    parameter integer SEQ_W           = 8,
    /* verilator lint_off UNUSEDPARAM */
    // Header slots carry socket fields through unchanged
    parameter integer SOCKET_W        = 2,
    /* verilator lint_on UNUSEDPARAM */
    parameter integer REQ_CREDITS_MAX = 128,
    parameter integer SNP_CREDITS     = 64,
    parameter integer RSP_CREDITS     = 128,
    parameter integer DAT_CREDITS     = 128,
    parameter integer QUEUE_DEPTH     = 4,
    parameter integer LOOP_W          = 16
) (
    input wire clk,
    input wire rst_n,

    // Class messages
    input  wire         req_valid,
    output wire         req_ready,
    input  wire [127:0] req_hdr,
    input  wire [511:0] req_data,
    input  wire         snp_valid,
    output wire         snp_ready,
    input  wire [127:0] snp_hdr,
    input  wire         rsp_valid,
    output wire         rsp_ready,
    input  wire [127:0] rsp_hdr,
    input  wire         dat_valid,
    output wire         dat_ready,
    input  wire [127:0] dat_hdr,
    input  wire [511:0] dat_data,

    // Own receiver state
    input wire             rx_link_up,
    input wire             rx_link_down,
    input wire             rx_init_seen,
    input wire [SEQ_W-1:0] rx_ack_seq,
    input wire             rx_replay_req,
    input wire             rx_replay_epoch,

    // Peer feedback
    input wire             rx_peer_valid,
    input wire [SEQ_W-1:0] rx_peer_ack,
    input wire             rx_peer_replay_req,
    input wire             rx_peer_replay_epoch,
    input wire             rx_peer_credit_valid,
    input wire [     11:0] rx_peer_credit,

    // Credit returns
    input  wire [7:0] rx_return_req,
    input  wire [7:0] rx_return_snp,
    input  wire [7:0] rx_return_rsp,
    input  wire [7:0] rx_return_dat,
    output wire       tx_return_take,
    output wire [2:0] tx_return_req,
    output wire [2:0] tx_return_snp,
    output wire [2:0] tx_return_rsp,
    output wire [2:0] tx_return_dat,

    // Configuration and status
    input  wire [15:0] cfg_replay_timer,
    input  wire [ 7:0] cfg_replay_limit,
    output wire        tx_replay_limit_hit,
    output wire        stat_replay,
    output wire        stat_replay_timeout,
    output wire        stat_credit_error,

    // Replay loop for the own receiver
    output wire              tx_loop_valid,
    output wire [LOOP_W-1:0] tx_loop_cycles,

    // PHY
    output wire         phy_tx_valid,
    output wire [575:0] phy_tx_flit,

    // Enable from the own receiver
    input wire rx_link_enabled
);

  // Only part of each shared table is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "mcb_flit.vh"
  `include "mcb_crc32_matrix.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer HdrW = MCB_SLOT_W;
  localparam integer LineW = MCB_SLOTS * MCB_SLOT_W;
  localparam integer CreditW = MCB_CREDIT_W;
  localparam integer StoreW = 4 * MCB_CREDIT_W + MCB_CRC_W + MCB_SLOTS * MCB_SLOT_W;
  localparam integer SeqPadW = MCB_SEQ_FIELD_W - SEQ_W;

  wire link_active;

  assign link_active = rx_link_up && !rx_link_down;

  // Queue each class, refuse messages while disabled, and drop every message while down
  // A full queue holds ready low for the first cycle of link-down only, while it drains.
  wire                         req_head_valid;
  wire                         snp_head_valid;
  wire                         rsp_head_valid;
  wire                         dat_head_valid;
  wire [       HdrW+LineW-1:0] req_head;
  wire [             HdrW-1:0] snp_head;
  wire [             HdrW-1:0] rsp_head;
  wire [       HdrW+LineW-1:0] dat_head;
  wire                         req_take;
  wire                         snp_take;
  wire                         rsp_take;
  wire                         dat_take;
  wire                         req_queue_ready;
  wire                         snp_queue_ready;
  wire                         rsp_queue_ready;
  wire                         dat_queue_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  // Queue and credit counts are read by the bound checker only
  wire [$clog2(QUEUE_DEPTH):0] req_count;
  wire [$clog2(QUEUE_DEPTH):0] snp_count;
  wire [$clog2(QUEUE_DEPTH):0] rsp_count;
  wire [$clog2(QUEUE_DEPTH):0] dat_count;

  mcb_link_tx_queue #(
      .WIDTH(HdrW + LineW),
      .DEPTH(QUEUE_DEPTH)
  ) u_req_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .drop      (rx_link_down),
      .in_valid  (req_valid && rx_link_enabled),
      .in_ready  (req_queue_ready),
      .in_data   ({req_data, req_hdr}),
      .head_valid(req_head_valid),
      .head_data (req_head),
      .take      (req_take),
      .count     (req_count)
  );

  mcb_link_tx_queue #(
      .WIDTH(HdrW),
      .DEPTH(QUEUE_DEPTH)
  ) u_snp_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .drop      (rx_link_down),
      .in_valid  (snp_valid && rx_link_enabled),
      .in_ready  (snp_queue_ready),
      .in_data   (snp_hdr),
      .head_valid(snp_head_valid),
      .head_data (snp_head),
      .take      (snp_take),
      .count     (snp_count)
  );

  mcb_link_tx_queue #(
      .WIDTH(HdrW),
      .DEPTH(QUEUE_DEPTH)
  ) u_rsp_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .drop      (rx_link_down),
      .in_valid  (rsp_valid && rx_link_enabled),
      .in_ready  (rsp_queue_ready),
      .in_data   (rsp_hdr),
      .head_valid(rsp_head_valid),
      .head_data (rsp_head),
      .take      (rsp_take),
      .count     (rsp_count)
  );

  mcb_link_tx_queue #(
      .WIDTH(HdrW + LineW),
      .DEPTH(QUEUE_DEPTH)
  ) u_dat_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .drop      (rx_link_down),
      .in_valid  (dat_valid && rx_link_enabled),
      .in_ready  (dat_queue_ready),
      .in_data   ({dat_data, dat_hdr}),
      .head_valid(dat_head_valid),
      .head_data (dat_head),
      .take      (dat_take),
      .count     (dat_count)
  );

  assign req_ready = req_queue_ready && rx_link_enabled;
  assign snp_ready = snp_queue_ready && rx_link_enabled;
  assign rsp_ready = rsp_queue_ready && rx_link_enabled;
  assign dat_ready = dat_queue_ready && rx_link_enabled;

  // Track the RSP messages queued ahead of each snoop
  // A queue that is dropping pops one entry a cycle, so those pops count as leaving too.
  wire                         rsp_enter;
  wire                         rsp_leave;
  wire                         snp_push;
  wire                         snp_pop;
  wire [$clog2(QUEUE_DEPTH):0] snp_head_wait;
  wire                         snp_rsp_clear;
  wire                         snp_rsp_last;

  assign rsp_enter = rsp_valid && rsp_ready;
  assign rsp_leave = rsp_take || (rx_link_down && (rsp_count != 0));
  assign snp_push  = snp_valid && snp_ready && !(snp_take && (snp_count == 0));
  assign snp_pop   = (snp_count != 0) && (snp_take || rx_link_down);

  mcb_link_tx_order #(
      .DEPTH(QUEUE_DEPTH)
  ) u_order (
      .clk          (clk),
      .rst_n        (rst_n),
      .rsp_count    (rsp_count),
      .rsp_enter    (rsp_enter),
      .rsp_leave    (rsp_leave),
      .snp_count    (snp_count),
      .snp_push     (snp_push),
      .snp_pop      (snp_pop),
      .snp_head_wait(snp_head_wait)
  );

  assign snp_rsp_clear = snp_head_wait == 0;
  assign snp_rsp_last  = snp_head_wait == 1;

  // Credit counters
  wire                                 peer_credit_valid;
  wire                                 req_credit_ok;
  wire                                 snp_credit_ok;
  wire                                 rsp_credit_ok;
  wire                                 dat_credit_ok;
  wire [                          3:0] credit_overflow;
  wire [$clog2(REQ_CREDITS_MAX+1)-1:0] req_credit_count;
  wire [    $clog2(SNP_CREDITS+1)-1:0] snp_credit_count;
  wire [    $clog2(RSP_CREDITS+1)-1:0] rsp_credit_count;
  wire [    $clog2(DAT_CREDITS+1)-1:0] dat_credit_count;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                                  credit_error_q;

  assign peer_credit_valid = rx_peer_credit_valid && link_active;

  mcb_link_tx_credit #(
      .CREDITS_MAX(REQ_CREDITS_MAX),
      .RETURN_W   (CreditW)
  ) u_req_credit (
      .clk         (clk),
      .rst_n       (rst_n),
      .return_valid(peer_credit_valid),
      .return_count(rx_peer_credit[MCB_CTRL_CRD_REQ_LSB-MCB_CTRL_CRD_REQ_LSB+:CreditW]),
      .spend       (req_take),
      .available   (req_credit_ok),
      .overflow    (credit_overflow[0]),
      .count       (req_credit_count)
  );

  mcb_link_tx_credit #(
      .CREDITS_MAX(SNP_CREDITS),
      .RETURN_W   (CreditW)
  ) u_snp_credit (
      .clk         (clk),
      .rst_n       (rst_n),
      .return_valid(peer_credit_valid),
      .return_count(rx_peer_credit[MCB_CTRL_CRD_SNP_LSB-MCB_CTRL_CRD_REQ_LSB+:CreditW]),
      .spend       (snp_take),
      .available   (snp_credit_ok),
      .overflow    (credit_overflow[1]),
      .count       (snp_credit_count)
  );

  mcb_link_tx_credit #(
      .CREDITS_MAX(RSP_CREDITS),
      .RETURN_W   (CreditW)
  ) u_rsp_credit (
      .clk         (clk),
      .rst_n       (rst_n),
      .return_valid(peer_credit_valid),
      .return_count(rx_peer_credit[MCB_CTRL_CRD_RSP_LSB-MCB_CTRL_CRD_REQ_LSB+:CreditW]),
      .spend       (rsp_take),
      .available   (rsp_credit_ok),
      .overflow    (credit_overflow[2]),
      .count       (rsp_credit_count)
  );

  mcb_link_tx_credit #(
      .CREDITS_MAX(DAT_CREDITS),
      .RETURN_W   (CreditW)
  ) u_dat_credit (
      .clk         (clk),
      .rst_n       (rst_n),
      .return_valid(peer_credit_valid),
      .return_count(rx_peer_credit[MCB_CTRL_CRD_DAT_LSB-MCB_CTRL_CRD_REQ_LSB+:CreditW]),
      .spend       (dat_take),
      .available   (dat_credit_ok),
      .overflow    (credit_overflow[3]),
      .count       (dat_credit_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_error_q <= 1'b0;
    end else begin
      credit_error_q <= |credit_overflow;
    end
  end

  assign stat_credit_error = credit_error_q;

  // Arbitration, stage 1, and slot packing, stage 2
  wire                 build_enable;
  wire                 squash;
  wire                 seq_alloc;
  wire [    SEQ_W-1:0] seq_next;
  wire                 store_valid;
  wire [    SEQ_W-1:0] store_seq;
  wire [   StoreW-1:0] store_data;
  wire                 flit_send_s2;
  wire [    SEQ_W-1:0] flit_seq_s2;
  wire [4*CreditW-1:0] flit_credit_s2;
  wire [    LineW-1:0] flit_slots_s2;
  wire [MCB_CRC_W-1:0] flit_part_s2;

  mcb_link_tx_pack #(
      .SEQ_W(SEQ_W)
  ) u_pack (
      .clk           (clk),
      .rst_n         (rst_n),
      .req_head_valid(req_head_valid),
      .req_head_hdr  (req_head[HdrW-1:0]),
      .req_head_data (req_head[HdrW+:LineW]),
      .req_credit_ok (req_credit_ok),
      .req_take      (req_take),
      .snp_head_valid(snp_head_valid),
      .snp_head_hdr  (snp_head),
      .snp_credit_ok (snp_credit_ok),
      .snp_rsp_clear (snp_rsp_clear),
      .snp_rsp_last  (snp_rsp_last),
      .snp_take      (snp_take),
      .rsp_head_valid(rsp_head_valid),
      .rsp_head_hdr  (rsp_head),
      .rsp_credit_ok (rsp_credit_ok),
      .rsp_take      (rsp_take),
      .dat_head_valid(dat_head_valid),
      .dat_head_hdr  (dat_head[HdrW-1:0]),
      .dat_head_data (dat_head[HdrW+:LineW]),
      .dat_credit_ok (dat_credit_ok),
      .dat_take      (dat_take),
      .rx_return_req (rx_return_req),
      .rx_return_snp (rx_return_snp),
      .rx_return_rsp (rx_return_rsp),
      .rx_return_dat (rx_return_dat),
      .tx_return_take(tx_return_take),
      .tx_return_req (tx_return_req),
      .tx_return_snp (tx_return_snp),
      .tx_return_rsp (tx_return_rsp),
      .tx_return_dat (tx_return_dat),
      .build_enable  (build_enable),
      .seq_next      (seq_next),
      .squash        (squash),
      .seq_alloc     (seq_alloc),
      .store_valid   (store_valid),
      .store_seq     (store_seq),
      .store_data    (store_data),
      .flit_send_s2  (flit_send_s2),
      .flit_seq_s2   (flit_seq_s2),
      .flit_credit_s2(flit_credit_s2),
      .flit_slots_s2 (flit_slots_s2),
      .flit_part_s2  (flit_part_s2)
  );

  // Sequence window and replay buffer
  wire              replay_send_s2;
  wire [ SEQ_W-1:0] replay_seq_s2;
  wire [StoreW-1:0] replay_data_s2;

  // Sequenced flit that stage 3 sends, new or replayed
  wire              sent_valid_s3;
  wire [ SEQ_W-1:0] sent_seq_s3;

  assign sent_valid_s3 = flit_send_s2 || replay_send_s2;
  assign sent_seq_s3   = flit_send_s2 ? flit_seq_s2 : replay_seq_s2;

  mcb_link_tx_replay #(
      .SEQ_W  (SEQ_W),
      .STORE_W(StoreW),
      .LOOP_W (LOOP_W)
  ) u_replay (
      .clk                 (clk),
      .rst_n               (rst_n),
      .link_active         (link_active),
      .rx_peer_valid       (rx_peer_valid),
      .rx_peer_ack         (rx_peer_ack),
      .rx_peer_replay_req  (rx_peer_replay_req),
      .rx_peer_replay_epoch(rx_peer_replay_epoch),
      .cfg_replay_timer    (cfg_replay_timer),
      .cfg_replay_limit    (cfg_replay_limit),
      .seq_alloc           (seq_alloc),
      .seq_next            (seq_next),
      .build_enable        (build_enable),
      .squash              (squash),
      .sent_valid          (sent_valid_s3),
      .sent_seq            (sent_seq_s3),
      .store_valid         (store_valid),
      .store_seq           (store_seq),
      .store_data          (store_data),
      .replay_send_s2      (replay_send_s2),
      .replay_seq_s2       (replay_seq_s2),
      .replay_data_s2      (replay_data_s2),
      .loop_valid          (tx_loop_valid),
      .loop_cycles         (tx_loop_cycles),
      .tx_replay_limit_hit (tx_replay_limit_hit),
      .stat_replay         (stat_replay),
      .stat_replay_timeout (stat_replay_timeout)
  );

  // Pick the flit body, stage 3
  reg  [MCB_CTRL_W-1:0] ctrl_s3;
  reg  [     LineW-1:0] slots_s3;
  reg  [ MCB_CRC_W-1:0] slot_part_s3;
  reg  [     SEQ_W-1:0] seq_s3;
  reg  [ 4*CreditW-1:0] credit_s3;
  wire [ MCB_CRC_W-1:0] idle_part;
  wire [ MCB_CRC_W-1:0] ctrl_part_s3;
  wire [ MCB_CRC_W-1:0] crc_s3;
  reg  [MCB_FLIT_W-1:0] flit_s3;
  reg                   valid_s3;

  // Slot part of an all-zero slot field
  mcb_crc32_slots u_crc_idle (
      .slots({LineW{1'b0}}),
      .part (idle_part)
  );

  always @(*) begin
    ctrl_s3 = {MCB_CTRL_W{1'b0}};
    slots_s3 = {LineW{1'b0}};
    slot_part_s3 = idle_part;
    seq_s3 = {SEQ_W{1'b0}};
    credit_s3 = {(4 * CreditW) {1'b0}};

    if (rx_link_down || !rx_link_enabled) begin
      ctrl_s3[MCB_CTRL_KIND_LSB+:2] = MCB_KIND_IDLE;
    end else if (!rx_link_up) begin
      ctrl_s3[MCB_CTRL_KIND_LSB+:2] = MCB_KIND_INIT;
      ctrl_s3[MCB_CTRL_FLAG_BIT] = rx_init_seen;
    end else begin
      if (flit_send_s2) begin
        ctrl_s3[MCB_CTRL_KIND_LSB+:2] = MCB_KIND_SEQ;
        seq_s3 = flit_seq_s2;
        credit_s3 = flit_credit_s2;
        slots_s3 = flit_slots_s2;
        slot_part_s3 = flit_part_s2;
      end else if (replay_send_s2) begin
        ctrl_s3[MCB_CTRL_KIND_LSB+:2] = MCB_KIND_SEQ;
        seq_s3 = replay_seq_s2;
        credit_s3 = replay_data_s2[LineW+MCB_CRC_W+:4*CreditW];
        slots_s3 = replay_data_s2[LineW-1:0];
        slot_part_s3 = replay_data_s2[LineW+:MCB_CRC_W];
      end else begin
        ctrl_s3[MCB_CTRL_KIND_LSB+:2] = MCB_KIND_IDLE;
      end
      ctrl_s3[MCB_CTRL_SEQ_LSB+:MCB_SEQ_FIELD_W] = {{SeqPadW{1'b0}}, seq_s3};
      ctrl_s3[MCB_CTRL_ACK_LSB+:MCB_SEQ_FIELD_W] = {{SeqPadW{1'b0}}, rx_ack_seq};
      ctrl_s3[MCB_CTRL_CRD_REQ_LSB+:4*CreditW] = credit_s3;
      ctrl_s3[MCB_CTRL_FLAG_BIT] = rx_replay_req;
      ctrl_s3[MCB_CTRL_EPOCH_BIT] = rx_replay_epoch;
    end
  end

  // Fold the control part into the CRC
  mcb_crc32_ctrl u_crc_ctrl (
      .ctrl(ctrl_s3),
      .part(ctrl_part_s3)
  );

  assign crc_s3 = slot_part_s3 ^ ctrl_part_s3 ^ MCB_CRC32_CONST;

  // Output register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
      flit_s3  <= {MCB_FLIT_W{1'b0}};
    end else begin
      valid_s3 <= 1'b1;
      flit_s3  <= {crc_s3, slots_s3, ctrl_s3};
    end
  end

  assign phy_tx_valid = valid_s3;
  assign phy_tx_flit  = flit_s3;

endmodule
