// Slice-to-register formats and error kinds

// Shared by every unit, so most modules use only part of it
/* verilator lint_off UNUSEDPARAM */

// Error log kinds
localparam integer ERK_W = 4;
localparam [ERK_W-1:0] ERK_NONE = 4'd0;
localparam [ERK_W-1:0] ERK_DATA_CE = 4'd1;
localparam [ERK_W-1:0] ERK_DATA_UE = 4'd2;
localparam [ERK_W-1:0] ERK_DIR_CE = 4'd3;
localparam [ERK_W-1:0] ERK_DIR_UE = 4'd4;
localparam [ERK_W-1:0] ERK_DIR_UE_UNFENCED = 4'd5;
localparam [ERK_W-1:0] ERK_POISON = 4'd6;
localparam [ERK_W-1:0] ERK_POISON_FULL = 4'd7;
localparam [ERK_W-1:0] ERK_AXI_READ = 4'd8;
localparam [ERK_W-1:0] ERK_AXI_WRITE = 4'd9;
localparam [ERK_W-1:0] ERK_PROTOCOL = 4'd10;

// Error report of one slice and cycle, the first report in full and a count of the rest
localparam integer ERR_SET_W = 16;
localparam integer ERR_SYN_W = ECC_CHECK_W;
localparam integer ERR_EXTRA_W = 5;
localparam integer ERF_KIND_LSB = 0;
localparam integer ERF_EXTRA_LSB = ERF_KIND_LSB + ERK_W;
localparam integer ERF_SET_LSB = ERF_EXTRA_LSB + ERR_EXTRA_W;
localparam integer ERF_WAY_LSB = ERF_SET_LSB + ERR_SET_W;
localparam integer ERF_SYN_LSB = ERF_WAY_LSB + WAY_W;
localparam integer ERF_LINE_LSB = ERF_SYN_LSB + ERR_SYN_W;
localparam integer ERF_HART_LSB = ERF_LINE_LSB + LINE_W;
localparam integer ERF_TRK_LSB = ERF_HART_LSB + HART_W;
localparam integer ERR_REC_W = ERF_TRK_LSB + TRK_W;

// Counter events of one slice and cycle, with the number of lines lost in each partition
localparam integer CEF_READ_LSB = 0;
localparam integer CEF_HIT_LSB = CEF_READ_LSB + 1;
localparam integer CEF_PART_LSB = CEF_HIT_LSB + 1;
localparam integer CEF_FILL_LSB = CEF_PART_LSB + PART_W;
localparam integer CEF_FILL_PART_LSB = CEF_FILL_LSB + 1;
localparam integer CEF_DROP_LSB = CEF_FILL_PART_LSB + PART_W;
localparam integer CEF_DROP_PART_LSB = CEF_DROP_LSB + 1;
localparam integer CEF_MOVE_LSB = CEF_DROP_PART_LSB + PART_W;
localparam integer CEF_MOVE_PART_LSB = CEF_MOVE_LSB + 1;
localparam integer CEF_LOST_LSB = CEF_MOVE_PART_LSB + PART_W;
localparam integer CNT_EVT_W = CEF_LOST_LSB + NUM_PARTS * WAY_COUNT_W;

// Error injection request, shared by both structures
localparam integer INJ_SEL_W = 9;
localparam integer IJF_WAYS_LSB = 0;
localparam integer IJF_BIT0_LSB = IJF_WAYS_LSB + NUM_WAYS;
localparam integer IJF_BIT1_LSB = IJF_BIT0_LSB + INJ_SEL_W;
localparam integer IJF_TWO_LSB = IJF_BIT1_LSB + INJ_SEL_W;
localparam integer IJF_BIT2_LSB = IJF_TWO_LSB + 1;
localparam integer IJF_THREE_LSB = IJF_BIT2_LSB + INJ_SEL_W;
localparam integer INJ_REQ_W = IJF_THREE_LSB + 1;

// Software clears of the fence and poisoned-line tables
localparam integer FENCE_IDX_W = 2;
localparam integer POISON_IDX_W = 3;
/* verilator lint_on UNUSEDPARAM */
