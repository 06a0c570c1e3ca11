// Maunder-CCB flit, slot and link message fields

// Flit layout
localparam integer MCB_FLIT_W = 576;
localparam integer MCB_CTRL_W = 32;
localparam integer MCB_SLOT_W = 128;
localparam integer MCB_SLOTS = 4;
localparam integer MCB_CRC_W = 32;
localparam integer MCB_FLIT_BODY_W = MCB_CTRL_W + MCB_SLOTS * MCB_SLOT_W;
localparam integer MCB_SLOT0_LSB = 32;
localparam integer MCB_CRC_LSB = 544;
localparam integer MCB_DATA_SLOTS = 4;

// Control field
localparam integer MCB_SEQ_FIELD_W = 8;
localparam integer MCB_CTRL_SEQ_LSB = 0;
localparam integer MCB_CTRL_ACK_LSB = 8;
localparam integer MCB_CREDIT_W = 3;
localparam integer MCB_CTRL_CRD_REQ_LSB = 16;
localparam integer MCB_CTRL_CRD_SNP_LSB = 19;
localparam integer MCB_CTRL_CRD_RSP_LSB = 22;
localparam integer MCB_CTRL_CRD_DAT_LSB = 25;
localparam integer MCB_CTRL_KIND_LSB = 28;
localparam integer MCB_CTRL_FLAG_BIT = 30;
localparam integer MCB_CTRL_EPOCH_BIT = 31;

// Flit kinds; the flag bit is the replay request, or init-seen in an init flit
localparam [1:0] MCB_KIND_IDLE = 2'd0;
localparam [1:0] MCB_KIND_SEQ = 2'd1;
localparam [1:0] MCB_KIND_INIT = 2'd2;

// Message classes
localparam integer MCB_CLASS_W = 2;
localparam [1:0] MCB_CLASS_REQ = 2'd0;
localparam [1:0] MCB_CLASS_SNP = 2'd1;
localparam [1:0] MCB_CLASS_RSP = 2'd2;
localparam [1:0] MCB_CLASS_DAT = 2'd3;

// Link opcodes; bits [4:3] give the class
localparam integer MCB_LOP_W = 5;
localparam [4:0] MCB_LOP_NOP = 5'd0;
localparam [4:0] MCB_LOP_READ_SHARED = 5'd1;
localparam [4:0] MCB_LOP_READ_UNIQUE = 5'd2;
localparam [4:0] MCB_LOP_CLEAN_UNIQUE = 5'd3;
localparam [4:0] MCB_LOP_WRITE_BACK = 5'd4;
localparam [4:0] MCB_LOP_EVICT = 5'd5;
localparam [4:0] MCB_LOP_SNP_SHARED = 5'd8;
localparam [4:0] MCB_LOP_SNP_UNIQUE = 5'd9;
localparam [4:0] MCB_LOP_SNP_BACK_INV = 5'd10;
localparam [4:0] MCB_LOP_COMP = 5'd16;
localparam [4:0] MCB_LOP_SNP_RESP = 5'd17;
localparam [4:0] MCB_LOP_COMP_ACK = 5'd18;
localparam [4:0] MCB_LOP_COMP_DATA = 5'd24;
localparam [4:0] MCB_LOP_SNP_RESP_DATA = 5'd25;

// Header slot fields
localparam integer MCB_HDR_OP_LSB = 0;
localparam integer MCB_HDR_ERR_BIT = 5;
localparam integer MCB_HDR_STATE_LSB = 6;
localparam integer MCB_HDR_DIRTY_BIT = 8;
localparam integer MCB_HDR_FWD_BIT = 9;
localparam integer MCB_HDR_SRC_LSB = 10;
localparam integer MCB_HDR_FWD_SOCKET_LSB = 12;
localparam integer MCB_HDR_TXNID_LSB = 14;
localparam integer MCB_HDR_DBID_LSB = 24;
localparam integer MCB_HDR_ADDR_LSB = 40;
localparam integer MCB_HDR_ADDR_W = 48;
