// Maunder-CCB APB register map

localparam integer MCB_APB_ADDR_W = 12;
localparam integer MCB_APB_DATA_W = 32;

// Register offsets
localparam [11:0] MCB_CSR_ID = 12'h000;
localparam [11:0] MCB_CSR_SOCKET = 12'h004;
localparam [11:0] MCB_CSR_LINK_CTRL = 12'h008;
localparam [11:0] MCB_CSR_LINK_STATUS = 12'h00C;
localparam [11:0] MCB_CSR_REPLAY_TIMER = 12'h010;
localparam [11:0] MCB_CSR_REPLAY_LIMIT = 12'h014;
localparam [11:0] MCB_CSR_REQ_CREDIT_SPLIT = 12'h018;
localparam [11:0] MCB_CSR_IRQ_STATUS = 12'h020;
localparam [11:0] MCB_CSR_IRQ_ENABLE = 12'h024;
localparam [11:0] MCB_CSR_ERR_KIND = 12'h030;
localparam [11:0] MCB_CSR_ERR_ADDR_LO = 12'h034;
localparam [11:0] MCB_CSR_ERR_ADDR_HI = 12'h038;
localparam [11:0] MCB_CSR_ERR_ID = 12'h03C;
localparam [11:0] MCB_CSR_ERR_STATUS = 12'h040;
localparam [11:0] MCB_CSR_CNT_BASE = 12'h080;
localparam [11:0] MCB_CSR_RANGE_BASE = 12'h100;
localparam integer MCB_CSR_RANGE_STRIDE = 16;
localparam [11:0] MCB_CSR_RANGE_END = 12'h1FF;

// Register fields, as low bit and width
localparam integer MCB_SOCKET_ID_LSB = 0;
localparam integer MCB_SOCKET_ID_W = 2;
localparam integer MCB_SOCKET_IS_4S_BIT = 8;
localparam integer MCB_LINK_CTRL_STRIDE = 1;
localparam integer MCB_LINK_STATUS_STRIDE = 4;
localparam integer MCB_LINK_STATUS_UP_BIT = 0;
localparam integer MCB_LINK_STATUS_DOWN_BIT = 1;
localparam integer MCB_LINK_STATUS_INIT_SEEN_BIT = 2;
localparam integer MCB_LINK_STATUS_REPLAY_WAIT_BIT = 3;
localparam integer MCB_REPLAY_TIMER_W = 16;
localparam integer MCB_REPLAY_LIMIT_W = 8;
localparam integer MCB_CREDIT_SPLIT_W = 8;
localparam integer MCB_ERR_KIND_LSB = 0;
localparam integer MCB_ERR_LINK_LSB = 4;
localparam integer MCB_ERR_LINK_W = 2;
localparam integer MCB_ERR_VALID_BIT = 31;
localparam integer MCB_ERR_ADDR_HI_W = 16;
localparam integer MCB_ERR_ID_W = 10;

// Identification value
localparam [31:0] MCB_CSR_ID_VALUE = 32'h4D43_4201;

// Range entry words: base low, base high, limit low, limit high with home and valid
localparam integer MCB_RANGE_BASE_LO = 0;
localparam integer MCB_RANGE_BASE_HI = 4;
localparam integer MCB_RANGE_LIMIT_LO = 8;
localparam integer MCB_RANGE_LIMIT_HI = 12;
localparam integer MCB_RANGE_ADDR_LO_LSB = 6;
localparam integer MCB_RANGE_ADDR_HI_W = 16;
localparam integer MCB_RANGE_HOME_LSB = 24;
localparam integer MCB_RANGE_HOME_W = 2;
localparam integer MCB_RANGE_VALID_BIT = 31;

// Reset values
localparam [15:0] MCB_REPLAY_TIMER_RESET = 16'd1024;
localparam [7:0] MCB_REPLAY_LIMIT_RESET = 8'd8;

// Error kinds, also the bit positions of the sticky status and interrupt registers
localparam integer MCB_ERR_KIND_W = 4;
localparam [3:0] MCB_ERR_NONE = 4'd0;
localparam [3:0] MCB_ERR_DECODE_MISS = 4'd1;
localparam [3:0] MCB_ERR_DECODE_LOCAL = 4'd2;
localparam [3:0] MCB_ERR_CRC = 4'd3;
localparam [3:0] MCB_ERR_SEQUENCE = 4'd4;
localparam [3:0] MCB_ERR_PROTOCOL = 4'd5;
localparam [3:0] MCB_ERR_CREDIT = 4'd6;
localparam [3:0] MCB_ERR_DIRTY_SHARED = 4'd7;
localparam [3:0] MCB_ERR_REPLAY_TIMEOUT = 4'd8;
localparam [3:0] MCB_ERR_PEER_RESET = 4'd9;
localparam [3:0] MCB_ERR_REPLAY_LIMIT = 4'd10;

// Counters, one word per counter and link at CNT_BASE + 4 * (counter * CNT_LINK_SLOTS + link)
localparam integer MCB_CNT_W = 32;
localparam integer MCB_CNT_LINK_SLOTS = 4;
localparam integer MCB_CNT_CRC = 0;
localparam integer MCB_CNT_SEQUENCE = 1;
localparam integer MCB_CNT_REPLAY = 2;
localparam integer MCB_CNT_REPLAY_TIMEOUT = 3;
localparam integer MCB_CNT_PROTOCOL = 4;
localparam integer MCB_CNT_DECODE = 5;
