// Home line states and granted states

// Shared by every unit, so most modules use only part of it
/* verilator lint_off UNUSEDPARAM */

// Home states
localparam integer HST_W = 3;
localparam [HST_W-1:0] HST_I = 3'd0;
localparam [HST_W-1:0] HST_S = 3'd1;
localparam [HST_W-1:0] HST_E = 3'd2;
localparam [HST_W-1:0] HST_O = 3'd3;
localparam [HST_W-1:0] HST_M = 3'd4;

// Granted state on Comp and CompData
localparam integer GRANT_W = 2;
localparam [GRANT_W-1:0] GRANT_NONE = 2'd0;
localparam [GRANT_W-1:0] GRANT_S = 2'd1;
localparam [GRANT_W-1:0] GRANT_E = 2'd2;
localparam [GRANT_W-1:0] GRANT_M = 2'd3;

// Resulting state in snoop responses
localparam RESP_I = 1'b0;
localparam RESP_S = 1'b1;
/* verilator lint_on UNUSEDPARAM */
