// Appleby-LLC fixed configuration

// Shared by every unit, so most modules use only part of it
/* verilator lint_off UNUSEDPARAM */

// Address and line
localparam integer ADDR_W = 48;
localparam integer LINE_OFFSET_W = 6;
localparam integer LINE_W = ADDR_W - LINE_OFFSET_W;
localparam integer BEAT_W = 1;
localparam integer BEATS_PER_LINE = 2;
localparam integer DATA_W = 256;
localparam integer STRB_W = DATA_W / 8;
localparam integer AMO_DATA_W = 64;

// Harts, transactions, partitions
localparam integer NUM_HARTS = 32;
localparam integer HART_W = 5;
localparam integer TXN_W = 6;
localparam integer NUM_PARTS = 8;
localparam integer PART_W = 3;
localparam integer MASK_W = 16;

// Ways and directory
localparam integer NUM_WAYS = 16;
localparam integer WAY_W = 4;
localparam integer WAY_COUNT_W = WAY_W + 1;
localparam integer RRPV_W = 2;
localparam integer RRPV_MAX = 3;
localparam integer RRPV_INSERT = 2;

// Trackers and memory-side buffers
localparam integer NUM_TRK = 48;
localparam integer NUM_EVT = 16;
localparam integer NUM_TRK_ALL = NUM_TRK + NUM_EVT;
localparam integer EVT_W = 4;
localparam integer TRK_W = 6;
localparam integer NUM_WBB = 16;
localparam integer WBB_W = 4;
localparam integer NUM_PWT = 32;
localparam integer NUM_FENCE = 4;
localparam integer NUM_POISON = 8;

// Grant reservations never take the last tracker
localparam integer MAX_GRANT_RSV = NUM_TRK - 1;

// Data banks and SECDED
localparam integer NUM_BANKS = 8;
localparam integer BANK_W = 3;
localparam integer ECC_WORD_W = 64;
localparam integer ECC_CHECK_W = 8;
localparam integer DATA_ECC_W = (DATA_W / ECC_WORD_W) * ECC_CHECK_W;

// Mesh endpoint buffer depths (credits granted after link-up)
localparam integer REQ_BUF_DEPTH = 16;
localparam integer RSP_BUF_DEPTH = 16;
localparam integer DAT_BUF_DEPTH = 16;
localparam integer CRD_W = 6;

// AXI
localparam integer AXI_RID_W = TRK_W;
localparam integer AXI_WID_W = WBB_W;
localparam integer AXI_LEN_W = 8;
localparam integer AXI_SIZE_W = 3;
localparam integer AXI_BURST_W = 2;
localparam integer AXI_RESP_W = 2;
localparam [AXI_LEN_W-1:0] AXI_LINE_LEN = 8'd1;
localparam [AXI_SIZE_W-1:0] AXI_BEAT_SIZE = 3'd5;
localparam [AXI_BURST_W-1:0] AXI_BURST_INCR = 2'b01;
localparam [AXI_RESP_W-1:0] AXI_RESP_OKAY = 2'b00;
localparam [AXI_RESP_W-1:0] AXI_RESP_SLVERR = 2'b10;
localparam [AXI_RESP_W-1:0] AXI_RESP_DECERR = 2'b11;

// APB
localparam integer APB_ADDR_W = 16;
localparam integer APB_DATA_W = 32;
/* verilator lint_on UNUSEDPARAM */
