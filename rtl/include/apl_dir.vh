// Directory row layout

// Needs TAG_W and ECC_EN, so it is included after the module derives TAG_W
/* verilator lint_off UNUSEDPARAM */

// Way entry fields
localparam integer WYF_STATE_LSB = 0;
localparam integer WYF_TAG_LSB = WYF_STATE_LSB + HST_W;
localparam integer WYF_SHARERS_LSB = WYF_TAG_LSB + TAG_W;
localparam integer WYF_RRPV_LSB = WYF_SHARERS_LSB + NUM_HARTS;
localparam integer WYF_APART_LSB = WYF_RRPV_LSB + RRPV_W;
localparam integer WAY_DATA_W = WYF_APART_LSB + PART_W;

// Stored way entry, data then check bits
localparam integer WAY_CHECK_W = (ECC_EN != 0) ? ECC_CHECK_W : 0;
localparam integer WAY_STORE_W = WAY_DATA_W + WAY_CHECK_W;
localparam integer ROW_DATA_W = NUM_WAYS * WAY_DATA_W;
localparam integer ROW_STORE_W = NUM_WAYS * WAY_STORE_W;

// Set-banks, selected by the low set bits
localparam integer DIR_BANKS = 4;
localparam integer DIR_BANK_W = 2;

// Write queue
localparam integer DIR_WQ_DEPTH = 8;
localparam integer DIR_WQ_W = 3;
localparam integer DIR_WQ_COUNT_W = 4;

// Error injection bit index within a stored way entry
localparam integer INJ_BIT_W = 7;
/* verilator lint_on UNUSEDPARAM */
