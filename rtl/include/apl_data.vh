// Data array destination records

// Shared by the data array's paths, so most modules use only part of it
/* verilator lint_off UNUSEDPARAM */

// Array destination record
localparam integer ADF_SET_LSB = 0;
localparam integer ADF_WAY_LSB = ADF_SET_LSB + SET_W;
localparam integer ADF_TO_ARRAY_LSB = ADF_WAY_LSB + WAY_W;
localparam integer ADEST_W = ADF_TO_ARRAY_LSB + 1;

// Fill destination record
localparam integer FDF_SET_LSB = 0;
localparam integer FDF_WAY_LSB = FDF_SET_LSB + SET_W;
localparam integer FDF_TO_ARRAY_LSB = FDF_WAY_LSB + WAY_W;
localparam integer FDF_TO_HART_LSB = FDF_TO_ARRAY_LSB + 1;
localparam integer FDF_HART_LSB = FDF_TO_HART_LSB + 1;
localparam integer FDF_TXN_LSB = FDF_HART_LSB + HART_W;
localparam integer FDF_GRANT_LSB = FDF_TXN_LSB + TXN_W;
localparam integer FDF_ERR_LSB = FDF_GRANT_LSB + GRANT_W;
localparam integer FDEST_W = FDF_ERR_LSB + 1;

// Inbound destination kinds
localparam integer DEST_W = 2;
localparam [DEST_W-1:0] DEST_NONE = 2'd0;
localparam [DEST_W-1:0] DEST_ARRAY = 2'd1;
localparam [DEST_W-1:0] DEST_WBB = 2'd2;
localparam [DEST_W-1:0] DEST_AMO = 2'd3;
/* verilator lint_on UNUSEDPARAM */
