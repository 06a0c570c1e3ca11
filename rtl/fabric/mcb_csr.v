// Bridge control and status registers

module mcb_csr #(
    parameter integer NUM_LINKS   = 1,
    parameter integer ERR_SOURCES = 4,
    parameter integer REQ_CREDITS = 128
) (
    input wire clk,
    input wire rst_n,
    // Copy of the synchronized reset, from its own flop
    input wire rst_release,

    // APB
    input  wire        apb_psel,
    input  wire        apb_penable,
    input  wire        apb_pwrite,
    input  wire [11:0] apb_paddr,
    input  wire [31:0] apb_pwdata,
    output reg  [31:0] apb_prdata,
    output wire        apb_pready,
    output wire        apb_pslverr,
    output wire        irq,

    // Configuration
    output wire [            1:0] cfg_socket_id,
    output wire [           15:0] cfg_range_valid,
    output wire [      16*42-1:0] cfg_range_base,
    output wire [      16*42-1:0] cfg_range_limit,
    output wire [       16*2-1:0] cfg_range_home,
    output wire [           15:0] cfg_replay_timer,
    output wire [            7:0] cfg_replay_limit,
    output wire [NUM_LINKS*8-1:0] cfg_req_credits,
    output wire [  NUM_LINKS-1:0] cfg_link_enable,

    // Link status
    input wire [NUM_LINKS-1:0] link_up,
    input wire [NUM_LINKS-1:0] link_down,
    input wire [NUM_LINKS-1:0] link_init_seen,
    input wire [NUM_LINKS-1:0] link_replay_req,

    // Replay starts, counted without an error report
    input wire [NUM_LINKS-1:0] ev_replay,

    // Error reports, each counted
    input wire [ERR_SOURCES-1:0] err_valid,
    input wire [ERR_SOURCES*4-1:0] err_kind,
    input wire [ERR_SOURCES*48-1:0] err_addr,
    input wire [ERR_SOURCES*10-1:0] err_id,
    input wire [ERR_SOURCES*2-1:0] err_link
);

  // Shared include files define more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "mcb_defs.vh"
  `include "mcb_csr_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DATA_W = MCB_APB_DATA_W;
  localparam integer RANGES = MCB_RANGE_ENTRIES;
  localparam integer LINE_W = MCB_LINE_ADDR_W;
  localparam integer ADDR_W = MCB_ADDR_W;
  localparam integer TXNID_W = MCB_TXNID_W;
  localparam integer SOCKET_W = MCB_SOCKET_W;
  localparam integer KIND_W = MCB_ERR_KIND_W;
  localparam integer KINDS = 1 << KIND_W;
  localparam integer CNT_W = MCB_CNT_W;
  localparam integer LINK_CNTS = 5;
  localparam integer CNT_SLOTS = MCB_CNT_LINK_SLOTS;
  localparam integer CREDIT_W = MCB_CREDIT_SPLIT_W;
  localparam integer LINE_LO_W = DATA_W - MCB_RANGE_ADDR_LO_LSB;
  localparam integer LINE_HI_W = LINE_W - LINE_LO_W;
  localparam integer FOUR_SOCKET = (NUM_LINKS > 1) ? 1 : 0;
  localparam [9:0] CREDIT_TOTAL = REQ_CREDITS[9:0];
  localparam integer CNT_WORDS = (MCB_CNT_DECODE + 1) * CNT_SLOTS;
  // Scale the reset split to the proxy entries of a reduced build
  localparam integer CREDIT_LINK0 = MCB_REQ_CREDITS_4S_LINK0 * REQ_CREDITS / MCB_PROXY_ENTRIES;
  localparam integer CREDIT_LINK1 = MCB_REQ_CREDITS_4S_LINK1 * REQ_CREDITS / MCB_PROXY_ENTRIES;
  localparam integer CREDIT_LINK2 = MCB_REQ_CREDITS_4S_LINK2 * REQ_CREDITS / MCB_PROXY_ENTRIES;
  localparam integer CREDIT_2S = MCB_REQ_CREDITS_2S * REQ_CREDITS / MCB_PROXY_ENTRIES;
  localparam [23:0] CREDIT_RESET_4S = {CREDIT_LINK2[7:0], CREDIT_LINK1[7:0], CREDIT_LINK0[7:0]};
  localparam [23:0] CREDIT_RESET_ALL = (NUM_LINKS > 1) ? CREDIT_RESET_4S : {16'd0, CREDIT_2S[7:0]};
  localparam [NUM_LINKS*CREDIT_W-1:0] CREDIT_RESET = CREDIT_RESET_ALL[NUM_LINKS*CREDIT_W-1:0];
  localparam [11:0] CNT_END = MCB_CSR_CNT_BASE + CNT_WORDS[9:0] * 3'd4;
  localparam integer CNT_KINDS = MCB_CNT_DECODE + 1;
  localparam integer TALLY_W = $clog2(ERR_SOURCES + 2);
  localparam [2:0] CNT_NONE = 3'd7;
  localparam [KINDS-1:0] KIND_ONE = {{(KINDS - 1) {1'b0}}, 1'b1};
  localparam [KINDS-1:0] KIND_BITS = (KIND_ONE << (MCB_ERR_REPLAY_LIMIT + 4'd1)) - (KIND_ONE << 1);

  // Register state
  reg [SOCKET_W-1:0] socket_id_q;
  reg [MCB_REPLAY_TIMER_W-1:0] replay_timer_q;
  reg [MCB_REPLAY_LIMIT_W-1:0] replay_limit_q;
  reg [NUM_LINKS*CREDIT_W-1:0] credit_q;
  reg [NUM_LINKS-1:0] link_enable_q;
  reg [KINDS-1:0] irq_status_q;
  reg [KINDS-1:0] irq_enable_q;
  reg [KINDS-1:0] err_status_q;
  reg [KIND_W-1:0] err_kind_q;
  reg [MCB_ERR_LINK_W-1:0] err_link_q;
  reg [ADDR_W-1:0] err_addr_q;
  reg [TXNID_W-1:0] err_id_q;
  reg [RANGES-1:0] range_valid_q;
  reg [RANGES*LINE_W-1:0] range_base_q;
  reg [RANGES*LINE_W-1:0] range_limit_q;
  reg [RANGES*SOCKET_W-1:0] range_home_q;
  reg [LINK_CNTS*NUM_LINKS*CNT_W-1:0] cnt_link_q;
  reg [CNT_W-1:0] cnt_decode_q;

  // Decode the APB access
  wire apb_access = apb_psel && apb_penable;
  wire apb_aligned = (apb_paddr[1:0] == 2'b00);
  wire [11:0] apb_word = {apb_paddr[11:2], 2'b00};

  wire hit_id = (apb_word == MCB_CSR_ID);
  wire hit_socket = (apb_word == MCB_CSR_SOCKET);
  wire hit_link_ctrl = (apb_word == MCB_CSR_LINK_CTRL);
  wire hit_link_status = (apb_word == MCB_CSR_LINK_STATUS);
  wire hit_replay_timer = (apb_word == MCB_CSR_REPLAY_TIMER);
  wire hit_replay_limit = (apb_word == MCB_CSR_REPLAY_LIMIT);
  wire hit_credit = (apb_word == MCB_CSR_REQ_CREDIT_SPLIT);
  wire hit_irq_status = (apb_word == MCB_CSR_IRQ_STATUS);
  wire hit_irq_enable = (apb_word == MCB_CSR_IRQ_ENABLE);
  wire hit_err_kind = (apb_word == MCB_CSR_ERR_KIND);
  wire hit_err_addr_lo = (apb_word == MCB_CSR_ERR_ADDR_LO);
  wire hit_err_addr_hi = (apb_word == MCB_CSR_ERR_ADDR_HI);
  wire hit_err_id = (apb_word == MCB_CSR_ERR_ID);
  wire hit_err_status = (apb_word == MCB_CSR_ERR_STATUS);
  wire hit_cnt = (apb_word >= MCB_CSR_CNT_BASE) && (apb_word < CNT_END);
  wire hit_range = (apb_word >= MCB_CSR_RANGE_BASE) && (apb_word <= MCB_CSR_RANGE_END);

  wire hit_any = hit_id || hit_socket || hit_link_ctrl || hit_link_status || hit_replay_timer || hit_replay_limit ||
      hit_credit || hit_irq_status || hit_irq_enable || hit_err_kind || hit_err_addr_lo ||
      hit_err_addr_hi || hit_err_id || hit_err_status || hit_cnt || hit_range;
  wire hit_read_only = hit_id || hit_link_status || hit_err_kind || hit_err_addr_lo ||
      hit_err_addr_hi || hit_err_id;

  // Check a credit split write
  wire [9:0] credit_sum = {2'b00, apb_pwdata[0*CREDIT_W+:CREDIT_W]} +
      {2'b00, apb_pwdata[1*CREDIT_W+:CREDIT_W]} + {2'b00, apb_pwdata[2*CREDIT_W+:CREDIT_W]};
  wire credit_refused = hit_credit && ((credit_sum > CREDIT_TOTAL) || (|link_enable_q));

  wire apb_error = apb_access &&
      (!apb_aligned || !hit_any || (apb_pwrite && (hit_read_only || credit_refused)));
  wire apb_write = apb_access && apb_pwrite && !apb_error;
  wire apb_read = apb_access && !apb_pwrite && !apb_error;

  // Hold every transfer while the block is in reset. The ready copy of the synchronizer's last
  // stage rises at the edge that releases the registers.
  assign apb_pready  = rst_release;
  assign apb_pslverr = apb_error;

  wire [3:0] range_index = apb_paddr[7:4];
  wire [1:0] range_word = apb_paddr[3:2];
  wire [2:0] cnt_index = apb_paddr[6:4];
  wire [1:0] cnt_link = apb_paddr[3:2];

  // Gather error reports
  reg [KINDS-1:0] report_set;
  reg report_any;
  reg [KIND_W-1:0] first_kind;
  reg [1:0] first_link;
  reg [ADDR_W-1:0] first_addr;
  reg [TXNID_W-1:0] first_id;

  always @* begin : gather
    integer s;
    report_set = {KINDS{1'b0}};
    report_any = 1'b0;
    first_kind = MCB_ERR_NONE;
    first_link = 2'd0;
    first_addr = {ADDR_W{1'b0}};
    first_id   = {TXNID_W{1'b0}};
    for (s = ERR_SOURCES - 1; s >= 0; s = s - 1) begin
      if (err_valid[s]) begin
        report_any = 1'b1;
        report_set[err_kind[s*KIND_W+:KIND_W]] = 1'b1;
        first_kind = err_kind[s*KIND_W+:KIND_W];
        first_link = err_link[s*2+:2];
        first_addr = err_addr[s*ADDR_W+:ADDR_W];
        first_id = err_id[s*TXNID_W+:TXNID_W];
      end
    end
  end

  // Update the error log
  wire [KINDS-1:0] w1c_err = (apb_write && hit_err_status) ? apb_pwdata[KINDS-1:0] : {KINDS{1'b0}};
  wire [KINDS-1:0] w1c_irq = (apb_write && hit_irq_status) ? apb_pwdata[KINDS-1:0] : {KINDS{1'b0}};
  wire [KINDS-1:0] report_bits = report_set & KIND_BITS;
  wire err_held = |err_status_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_status_q <= {KINDS{1'b0}};
      irq_status_q <= {KINDS{1'b0}};
      err_kind_q <= MCB_ERR_NONE;
      err_link_q <= 2'd0;
      err_addr_q <= {ADDR_W{1'b0}};
      err_id_q <= {TXNID_W{1'b0}};
    end else begin
      err_status_q <= (err_status_q & ~w1c_err) | report_bits;
      irq_status_q <= (irq_status_q & ~w1c_irq) | report_bits;
      if (report_any && !err_held) begin
        err_kind_q <= first_kind;
        err_link_q <= first_link;
        err_addr_q <= first_addr;
        err_id_q   <= first_id;
      end
    end
  end

  assign irq = |(irq_status_q & irq_enable_q);

  // Counter of each error kind
  function automatic [2:0] counter_of;
    input [KIND_W-1:0] kind;
    begin
      case (kind)
        MCB_ERR_CRC: counter_of = MCB_CNT_CRC[2:0];
        MCB_ERR_SEQUENCE: counter_of = MCB_CNT_SEQUENCE[2:0];
        MCB_ERR_REPLAY_TIMEOUT: counter_of = MCB_CNT_REPLAY_TIMEOUT[2:0];
        MCB_ERR_PROTOCOL, MCB_ERR_CREDIT: counter_of = MCB_CNT_PROTOCOL[2:0];
        MCB_ERR_DECODE_MISS, MCB_ERR_DECODE_LOCAL: counter_of = MCB_CNT_DECODE[2:0];
        default: counter_of = CNT_NONE;
      endcase
    end
  endfunction

  // Tally the reports of each counter and link, DECODE at link 0 only
  wire [NUM_LINKS*TALLY_W-1:0] tally_next[0:CNT_KINDS-1];
  reg  [NUM_LINKS*TALLY_W-1:0] tally_q   [0:CNT_KINDS-1];
  reg  [        NUM_LINKS-1:0] replay_q;

  genvar gc;
  genvar gl;
  generate
    for (gc = 0; gc < CNT_KINDS; gc = gc + 1) begin : g_tally
      localparam [2:0] COUNTER = gc;

      for (gl = 0; gl < NUM_LINKS; gl = gl + 1) begin : g_link
        localparam [1:0] LINK = gl;
        localparam integer ANY_LINK = (gc == MCB_CNT_DECODE) ? 1 : 0;
        localparam integer COUNTED = (gc != MCB_CNT_DECODE || gl == 0) ? 1 : 0;
        reg [TALLY_W-1:0] sum;
        reg kind_hit;
        reg link_hit;

        always @* begin : add
          integer s;
          sum = {TALLY_W{1'b0}};
          for (s = 0; s < ERR_SOURCES; s = s + 1) begin
            kind_hit = (counter_of(err_kind[s*KIND_W+:KIND_W]) == COUNTER);
            link_hit = (ANY_LINK != 0) || (err_link[s*2+:2] == LINK);
            if (err_valid[s] && kind_hit && link_hit && (COUNTED != 0)) begin
              sum = sum + {{(TALLY_W - 1) {1'b0}}, 1'b1};
            end
          end
        end

        assign tally_next[gc][gl*TALLY_W+:TALLY_W] = sum;
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tally_q[gc] <= {(NUM_LINKS * TALLY_W) {1'b0}};
        end else begin
          tally_q[gc] <= tally_next[gc];
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_q <= {NUM_LINKS{1'b0}};
    end else begin
      replay_q <= ev_replay;
    end
  end

  // Count every tallied report and every replay start, saturating. The tally is a cycle old, so a
  // clear drops the errors of the cycle before its write, as an unregistered count would.
  wire cnt_clear = apb_write && hit_cnt;

  generate
    for (gc = 0; gc < LINK_CNTS; gc = gc + 1) begin : g_cnt
      for (gl = 0; gl < NUM_LINKS; gl = gl + 1) begin : g_link
        wire cnt_replay = (gc == MCB_CNT_REPLAY) && replay_q[gl];
        wire [TALLY_W-1:0] cnt_add = tally_q[gc][gl*TALLY_W+:TALLY_W] +
            {{(TALLY_W - 1) {1'b0}}, cnt_replay};
        wire [CNT_W-1:0] cnt_now = cnt_link_q[(gc*NUM_LINKS+gl)*CNT_W+:CNT_W];
        wire [CNT_W:0] cnt_sum = {1'b0, cnt_now} + {{(CNT_W + 1 - TALLY_W) {1'b0}}, cnt_add};

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            cnt_link_q[(gc*NUM_LINKS+gl)*CNT_W+:CNT_W] <= {CNT_W{1'b0}};
          end else if (cnt_clear) begin
            cnt_link_q[(gc*NUM_LINKS+gl)*CNT_W+:CNT_W] <= {CNT_W{1'b0}};
          end else if (cnt_sum[CNT_W]) begin
            cnt_link_q[(gc*NUM_LINKS+gl)*CNT_W+:CNT_W] <= {CNT_W{1'b1}};
          end else begin
            cnt_link_q[(gc*NUM_LINKS+gl)*CNT_W+:CNT_W] <= cnt_sum[CNT_W-1:0];
          end
        end
      end
    end
  endgenerate

  wire [CNT_W:0] decode_sum = {1'b0, cnt_decode_q} +
      {{(CNT_W + 1 - TALLY_W) {1'b0}}, tally_q[MCB_CNT_DECODE][TALLY_W-1:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_decode_q <= {CNT_W{1'b0}};
    end else if (cnt_clear) begin
      cnt_decode_q <= {CNT_W{1'b0}};
    end else if (decode_sum[CNT_W]) begin
      cnt_decode_q <= {CNT_W{1'b1}};
    end else begin
      cnt_decode_q <= decode_sum[CNT_W-1:0];
    end
  end

  // Write configuration registers

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      socket_id_q <= {SOCKET_W{1'b0}};
      replay_timer_q <= MCB_REPLAY_TIMER_RESET;
      replay_limit_q <= MCB_REPLAY_LIMIT_RESET;
      irq_enable_q <= {KINDS{1'b0}};
      credit_q <= CREDIT_RESET;
      link_enable_q <= {NUM_LINKS{1'b0}};
    end else if (apb_write) begin
      if (hit_socket) begin
        socket_id_q <= apb_pwdata[MCB_SOCKET_ID_LSB+:SOCKET_W];
      end
      if (hit_replay_timer) begin
        replay_timer_q <= apb_pwdata[MCB_REPLAY_TIMER_W-1:0];
      end
      if (hit_replay_limit) begin
        replay_limit_q <= apb_pwdata[MCB_REPLAY_LIMIT_W-1:0];
      end
      if (hit_irq_enable) begin
        irq_enable_q <= apb_pwdata[KINDS-1:0] & KIND_BITS;
      end
      if (hit_credit) begin
        credit_q <= apb_pwdata[NUM_LINKS*CREDIT_W-1:0];
      end

      // Enable bits stay set until reset
      if (hit_link_ctrl) begin
        link_enable_q <= link_enable_q | apb_pwdata[NUM_LINKS-1:0];
      end
    end
  end


  // Write the range table
  genvar gr;
  generate
    for (gr = 0; gr < RANGES; gr = gr + 1) begin : g_range
      wire range_write = apb_write && hit_range && (range_index == gr);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          range_valid_q[gr] <= 1'b0;
          range_base_q[gr*LINE_W+:LINE_W] <= {LINE_W{1'b0}};
          range_limit_q[gr*LINE_W+:LINE_W] <= {LINE_W{1'b0}};
          range_home_q[gr*SOCKET_W+:SOCKET_W] <= {SOCKET_W{1'b0}};
        end else if (range_write) begin
          case (range_word)
            2'd0: range_base_q[gr*LINE_W+:LINE_LO_W] <= apb_pwdata[31:32-LINE_LO_W];
            2'd1: range_base_q[gr*LINE_W+LINE_LO_W+:LINE_HI_W] <= apb_pwdata[LINE_HI_W-1:0];
            2'd2: range_limit_q[gr*LINE_W+:LINE_LO_W] <= apb_pwdata[31:32-LINE_LO_W];
            default: begin
              range_limit_q[gr*LINE_W+LINE_LO_W+:LINE_HI_W] <= apb_pwdata[LINE_HI_W-1:0];
              range_home_q[gr*SOCKET_W+:SOCKET_W] <= apb_pwdata[MCB_RANGE_HOME_LSB+:SOCKET_W];
              range_valid_q[gr] <= apb_pwdata[MCB_RANGE_VALID_BIT];
            end
          endcase
        end
      end
    end
  endgenerate

  // Read mux
  reg [DATA_W-1:0] read_cnt;
  reg [DATA_W-1:0] read_range;
  reg [DATA_W-1:0] read_credit;
  reg [DATA_W-1:0] read_link_status;
  reg [LINE_W-1:0] sel_base;
  reg [LINE_W-1:0] sel_limit;

  always @* begin : read_link
    integer l;
    read_link_status = {DATA_W{1'b0}};
    read_credit = {DATA_W{1'b0}};
    for (l = 0; l < NUM_LINKS; l = l + 1) begin
      read_link_status[MCB_LINK_STATUS_STRIDE*l+MCB_LINK_STATUS_UP_BIT] = link_up[l];
      read_link_status[MCB_LINK_STATUS_STRIDE*l+MCB_LINK_STATUS_DOWN_BIT] = link_down[l];
      read_link_status[MCB_LINK_STATUS_STRIDE*l+MCB_LINK_STATUS_INIT_SEEN_BIT] = link_init_seen[l];
      read_link_status[MCB_LINK_STATUS_STRIDE*l+MCB_LINK_STATUS_REPLAY_WAIT_BIT] = link_replay_req[l];
      read_credit[l*CREDIT_W+:CREDIT_W] = credit_q[l*CREDIT_W+:CREDIT_W];
    end
  end

  always @* begin : read_counter
    integer c;
    integer l;
    read_cnt = {DATA_W{1'b0}};
    for (c = 0; c < LINK_CNTS; c = c + 1) begin
      for (l = 0; l < NUM_LINKS; l = l + 1) begin
        if ((cnt_index == c[2:0]) && (cnt_link == l[1:0])) begin
          read_cnt = cnt_link_q[(c*NUM_LINKS+l)*CNT_W+:CNT_W];
        end
      end
    end
    if ((cnt_index == MCB_CNT_DECODE[2:0]) && (cnt_link == 2'd0)) begin
      read_cnt = cnt_decode_q;
    end
  end

  always @* begin : read_range_entry
    integer r;
    sel_base   = {LINE_W{1'b0}};
    sel_limit  = {LINE_W{1'b0}};
    read_range = {DATA_W{1'b0}};
    for (r = 0; r < RANGES; r = r + 1) begin
      if (range_index == r[3:0]) begin
        sel_base = range_base_q[r*LINE_W+:LINE_W];
        sel_limit = range_limit_q[r*LINE_W+:LINE_W];
        read_range[MCB_RANGE_HOME_LSB+:SOCKET_W] = range_home_q[r*SOCKET_W+:SOCKET_W];
        read_range[MCB_RANGE_VALID_BIT] = range_valid_q[r];
      end
    end
    case (range_word)
      2'd0: read_range = {sel_base[LINE_LO_W-1:0], {(DATA_W - LINE_LO_W) {1'b0}}};
      2'd1: read_range = {{(DATA_W - LINE_HI_W) {1'b0}}, sel_base[LINE_W-1:LINE_LO_W]};
      2'd2: read_range = {sel_limit[LINE_LO_W-1:0], {(DATA_W - LINE_LO_W) {1'b0}}};
      default: read_range[LINE_HI_W-1:0] = sel_limit[LINE_W-1:LINE_LO_W];
    endcase
  end

  always @* begin
    apb_prdata = {DATA_W{1'b0}};
    if (apb_read) begin
      case (1'b1)
        hit_id: apb_prdata = MCB_CSR_ID_VALUE;
        hit_socket: begin
          apb_prdata[MCB_SOCKET_ID_LSB+:SOCKET_W] = socket_id_q;
          apb_prdata[MCB_SOCKET_IS_4S_BIT] = (FOUR_SOCKET != 0);
        end
        hit_link_ctrl: apb_prdata[NUM_LINKS-1:0] = link_enable_q;
        hit_link_status: apb_prdata = read_link_status;
        hit_replay_timer: apb_prdata[MCB_REPLAY_TIMER_W-1:0] = replay_timer_q;
        hit_replay_limit: apb_prdata[MCB_REPLAY_LIMIT_W-1:0] = replay_limit_q;
        hit_credit: apb_prdata = read_credit;
        hit_irq_status: apb_prdata[KINDS-1:0] = irq_status_q;
        hit_irq_enable: apb_prdata[KINDS-1:0] = irq_enable_q;
        hit_err_kind: begin
          apb_prdata[MCB_ERR_KIND_LSB+:KIND_W] = err_kind_q;
          apb_prdata[MCB_ERR_LINK_LSB+:MCB_ERR_LINK_W] = err_link_q;
          apb_prdata[MCB_ERR_VALID_BIT] = err_held;
        end
        hit_err_addr_lo: apb_prdata = err_addr_q[31:0];
        hit_err_addr_hi: apb_prdata[ADDR_W-33:0] = err_addr_q[ADDR_W-1:32];
        hit_err_id: apb_prdata[TXNID_W-1:0] = err_id_q;
        hit_err_status: apb_prdata[KINDS-1:0] = err_status_q;
        hit_cnt: apb_prdata = read_cnt;
        hit_range: apb_prdata = read_range;
        default: ;
      endcase
    end
  end

  // Drive configuration
  assign cfg_socket_id = socket_id_q;
  assign cfg_range_valid = range_valid_q;
  assign cfg_range_base = range_base_q;
  assign cfg_range_limit = range_limit_q;
  assign cfg_range_home = range_home_q;
  assign cfg_replay_timer = replay_timer_q;
  assign cfg_replay_limit = replay_limit_q;
  assign cfg_req_credits = credit_q;
  assign cfg_link_enable = link_enable_q;

endmodule
