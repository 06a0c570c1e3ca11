// Maunder-CCB shared sizes and die-side fields

// Die-side widths
localparam integer MCB_ADDR_W = 48;
localparam integer MCB_LINE_OFFSET_W = 6;
localparam integer MCB_LINE_ADDR_W = MCB_ADDR_W - MCB_LINE_OFFSET_W;
localparam integer MCB_TXNID_W = 10;
localparam integer MCB_LINE_W = 512;
localparam integer MCB_STATE_W = 2;
localparam integer MCB_SOCKET_W = 2;

// dbid of an error completion; its CompAck is dropped
localparam [9:0] MCB_ERR_DBID = 10'd1023;

// Cache states
localparam [1:0] MCB_STATE_I = 2'd0;
localparam [1:0] MCB_STATE_S = 2'd1;
localparam [1:0] MCB_STATE_E = 2'd2;
localparam [1:0] MCB_STATE_M = 2'd3;

// Die REQ opcodes
localparam integer MCB_DREQ_OP_W = 3;
localparam [2:0] MCB_DREQ_READ_SHARED = 3'd0;
localparam [2:0] MCB_DREQ_READ_UNIQUE = 3'd1;
localparam [2:0] MCB_DREQ_CLEAN_UNIQUE = 3'd2;
localparam [2:0] MCB_DREQ_WRITE_BACK = 3'd3;
localparam [2:0] MCB_DREQ_EVICT = 3'd4;

// Die SNP opcodes
localparam integer MCB_DSNP_OP_W = 2;
localparam [1:0] MCB_DSNP_SNP_SHARED = 2'd0;
localparam [1:0] MCB_DSNP_SNP_UNIQUE = 2'd1;
localparam [1:0] MCB_DSNP_SNP_BACK_INV = 2'd2;

// Die RSP opcodes
localparam integer MCB_DRSP_OP_W = 2;
localparam [1:0] MCB_DRSP_COMP = 2'd0;
localparam [1:0] MCB_DRSP_SNP_RESP = 2'd1;
localparam [1:0] MCB_DRSP_COMP_ACK = 2'd2;

// Die DAT opcodes
localparam integer MCB_DDAT_OP_W = 2;
localparam [1:0] MCB_DDAT_COMP_DATA = 2'd0;
localparam [1:0] MCB_DDAT_SNP_RESP_DATA = 2'd1;
localparam [1:0] MCB_DDAT_WRITE_DATA = 2'd2;

// Table sizes of the full builds
localparam integer MCB_TRACKER_ENTRIES = 128;
localparam integer MCB_PROXY_ENTRIES = 128;
localparam integer MCB_GRANT_ENTRIES = 128;
localparam integer MCB_SNOOP_ENTRIES = 64;
localparam integer MCB_SNOOP_RESERVED = 8;
localparam integer MCB_REMOTE_SNOOP_ENTRIES = 64;
localparam integer MCB_FILTER_WAYS = 16;
localparam integer MCB_FILTER_SETS_FULL = 4096;
localparam integer MCB_FILTER_SETS_PNR = 256;
localparam integer MCB_RANGE_ENTRIES = 16;

// Link credits advertised per class
localparam integer MCB_REQ_CREDITS_2S = 128;
localparam integer MCB_SNP_CREDITS = 64;
localparam integer MCB_RSP_CREDITS = 128;
localparam integer MCB_DAT_CREDITS = 128;
localparam integer MCB_REQ_CREDITS_4S_LINK0 = 43;
localparam integer MCB_REQ_CREDITS_4S_LINK1 = 43;
localparam integer MCB_REQ_CREDITS_4S_LINK2 = 42;
