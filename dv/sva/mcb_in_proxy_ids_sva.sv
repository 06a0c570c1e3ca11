// CA-B transaction ID checker

module mcb_in_proxy_ids_sva #(
    parameter int PROXY_ENTRIES = 128
) (
    input logic clk,
    input logic rst_n,

    // CA-B requests, and the local home's CompData and Comp
    input logic       die_req_out_valid,
    input logic       die_req_out_ready,
    input logic [2:0] die_req_out_opcode,
    input logic [9:0] die_req_out_txnid,
    input logic       die_dat_in_valid,
    input logic       die_dat_in_ready,
    input logic [1:0] die_dat_in_opcode,
    input logic [9:0] die_dat_in_txnid,
    input logic [9:0] die_dat_in_dbid,
    input logic       die_rsp_in_valid,
    input logic       die_rsp_in_ready,
    input logic [1:0] die_rsp_in_opcode,
    input logic [9:0] die_rsp_in_txnid,

    // CA-B CompAck and WriteData
    input logic       die_rsp_out_valid,
    input logic       die_rsp_out_ready,
    input logic [1:0] die_rsp_out_opcode,
    input logic [9:0] die_rsp_out_txnid,
    input logic       die_dat_out_valid,
    input logic       die_dat_out_ready,
    input logic [1:0] die_dat_out_opcode,
    input logic [9:0] die_dat_out_txnid,

    // Proxy entry free
    input logic                             entry_retire,
    input logic [$clog2(PROXY_ENTRIES)-1:0] entry_retire_index
);

  localparam int Ids = 256;
  localparam logic [2:0] ReqWriteBack = 3'd3;
  localparam logic [1:0] RspComp = 2'd0;
  localparam logic [1:0] RspCompAck = 2'd2;
  localparam logic [1:0] DatCompData = 2'd0;
  localparam logic [1:0] DatWriteData = 2'd2;

  logic checking;
  /* verilator lint_off PINCONNECTEMPTY */
  mcb_sva_start u_start (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(),
      .checking  (checking)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Transfers
  wire       request = die_req_out_valid && die_req_out_ready;
  wire       request_wb = request && (die_req_out_opcode == ReqWriteBack);
  wire [7:0] request_id = die_req_out_txnid[7:0];
  wire       grant = die_dat_in_valid && die_dat_in_ready && (die_dat_in_opcode == DatCompData) &&
      (die_dat_in_txnid[9:8] == 2'd0);
  wire [7:0] grant_id = die_dat_in_txnid[7:0];
  wire       wb_comp = die_rsp_in_valid && die_rsp_in_ready && (die_rsp_in_opcode == RspComp) &&
      (die_rsp_in_txnid[9:8] == 2'd0);
  wire [7:0] wb_comp_id = die_rsp_in_txnid[7:0];
  wire       ack = die_rsp_out_valid && die_rsp_out_ready && (die_rsp_out_opcode == RspCompAck);
  wire       write_data = die_dat_out_valid && die_dat_out_ready &&
      (die_dat_out_opcode == DatWriteData);
  wire [7:0] write_data_id = die_dat_out_txnid[7:0];
  // A freed entry's IDs are its index and, for its victim WriteBack, 128 plus its index
  wire [7:0] retire_id = 8'(entry_retire_index);

  // Track each ID through its request, grant, CompAck, Comp and WriteData. A grant and another
  // ID's CompAck can meet in one cycle, so the grant's bit is written after the clears.
  logic [Ids-1:0] read_out_q;
  logic [Ids-1:0] ack_owed_q;
  logic [Ids-1:0] wb_out_q;
  logic [Ids-1:0] wd_owed_q;
  logic [    9:0] ack_dbid_q [Ids];
  logic [Ids-1:0] ack_match;
  logic [Ids-1:0] busy;

  always_comb begin
    for (int i = 0; i < Ids; i++) begin
      ack_match[i] = ack_owed_q[i] && (ack_dbid_q[i] == die_rsp_out_txnid);
    end
    busy = read_out_q | ack_owed_q | wb_out_q | wd_owed_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_out_q <= '0;
      ack_owed_q <= '0;
      wb_out_q   <= '0;
      wd_owed_q  <= '0;
    end else begin
      if (request && !request_wb) read_out_q[request_id] <= 1'b1;
      if (request_wb) begin
        wb_out_q[request_id]  <= 1'b1;
        wd_owed_q[request_id] <= 1'b1;
      end
      if (ack) ack_owed_q <= ack_owed_q & ~ack_match;
      if (grant && read_out_q[grant_id]) begin
        read_out_q[grant_id] <= 1'b0;
        ack_owed_q[grant_id] <= 1'b1;
        ack_dbid_q[grant_id] <= die_dat_in_dbid;
      end
      if (wb_comp) wb_out_q[wb_comp_id] <= 1'b0;
      if (write_data) wd_owed_q[write_data_id] <= 1'b0;
    end
  end

  // A CA-B request uses an ID that no earlier transaction still holds
  a_request_id_free :
  assert property (@(posedge clk) disable iff (!checking)
      request |-> (die_req_out_txnid[9:8] == 2'd0) && !busy[request_id]);

  // Every CompAck names exactly one grant that still owes it
  a_ack_names_grant :
  assert property (@(posedge clk) disable iff (!checking) ack |-> $onehot(ack_match));

  // Every WriteData follows its WriteBack, once
  a_write_data_owed :
  assert property (@(posedge clk) disable iff (!checking)
      write_data |-> (die_dat_out_txnid[9:8] == 2'd0) && wd_owed_q[write_data_id]);

  // A proxy entry is freed only when neither of its IDs is held at the local home or on its way
  a_entry_free_idle :
  assert property (@(posedge clk) disable iff (!checking)
      entry_retire |-> !busy[retire_id] && !busy[retire_id | 8'h80]);

endmodule

bind mcb_bridge mcb_in_proxy_ids_sva #(
    .PROXY_ENTRIES(PROXY_ENTRIES)
) u_ids_sva (
    .clk               (clk),
    .rst_n             (rst_sync_n),
    .die_req_out_valid (die_req_out_valid),
    .die_req_out_ready (die_req_out_ready),
    .die_req_out_opcode(die_req_out_opcode),
    .die_req_out_txnid (die_req_out_txnid),
    .die_dat_in_valid  (die_dat_in_valid),
    .die_dat_in_ready  (die_dat_in_ready),
    .die_dat_in_opcode (die_dat_in_opcode),
    .die_dat_in_txnid  (die_dat_in_txnid),
    .die_dat_in_dbid   (die_dat_in_dbid),
    .die_rsp_in_valid  (die_rsp_in_valid),
    .die_rsp_in_ready  (die_rsp_in_ready),
    .die_rsp_in_opcode (die_rsp_in_opcode),
    .die_rsp_in_txnid  (die_rsp_in_txnid),
    .die_rsp_out_valid (die_rsp_out_valid),
    .die_rsp_out_ready (die_rsp_out_ready),
    .die_rsp_out_opcode(die_rsp_out_opcode),
    .die_rsp_out_txnid (die_rsp_out_txnid),
    .die_dat_out_valid (die_dat_out_valid),
    .die_dat_out_ready (die_dat_out_ready),
    .die_dat_out_opcode(die_dat_out_opcode),
    .die_dat_out_txnid (die_dat_out_txnid),
    .entry_retire      (u_proxy.free_valid && u_proxy.free_advance),
    .entry_retire_index(u_proxy.free_index)
);
