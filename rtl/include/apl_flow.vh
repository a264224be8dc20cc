// Step vectors of a tracker flow

// Shared by the flow and its job builder, so each uses only part of it
/* verilator lint_off UNUSEDPARAM */

// Steps a flow needs, set by its plan and by outcomes
localparam integer NEED_EXP_ARRAY = 0;
localparam integer NEED_EXP_FILL = 1;
localparam integer NEED_SNP = 2;
localparam integer NEED_PULL = 3;
localparam integer NEED_READ = 4;
localparam integer NEED_RD_HART = 5;
localparam integer NEED_COMP = 6;
localparam integer NEED_RD_WBB = 7;
localparam integer NEED_CANCEL = 8;
localparam integer NEED_FLUSH = 9;
localparam integer NEED_DIRUPD = 10;
localparam integer NEED_ACK = 11;
localparam integer NEED_VIC = 12;
localparam integer NEED_OFFER = 13;
localparam integer NEED_AMO = 14;
localparam integer NEED_W = 15;

// Jobs loaded onto the issue ports
localparam integer LOAD_EXP_ARRAY = 0;
localparam integer LOAD_EXP_FILL = 1;
localparam integer LOAD_DROP = 2;
localparam integer LOAD_SNP = 3;
localparam integer LOAD_PULL = 4;
localparam integer LOAD_READ = 5;
localparam integer LOAD_RD_HART = 6;
localparam integer LOAD_COMP = 7;
localparam integer LOAD_RD_WBB = 8;
localparam integer LOAD_CANCEL = 9;
localparam integer LOAD_FLUSH = 10;
localparam integer LOAD_DIRUPD = 11;
localparam integer LOAD_AMO = 12;
localparam integer LOAD_W = 13;

// Transfers and completions seen
localparam integer SEEN_EXP_ARRAY = 0;
localparam integer SEEN_EXP_FILL = 1;
localparam integer SEEN_DROP = 2;
localparam integer SEEN_SNP = 3;
localparam integer SEEN_SNP_DATA = 4;
localparam integer SEEN_LANDED = 5;
localparam integer SEEN_FILL = 6;
localparam integer SEEN_RD_HART = 7;
localparam integer SEEN_RD_WBB = 8;
localparam integer SEEN_FLUSH = 9;
localparam integer SEEN_DIRUPD = 10;
localparam integer SEEN_ACK = 11;
localparam integer SEEN_SAFE = 12;
localparam integer SEEN_VIC = 13;
localparam integer SEEN_OFFER = 14;
localparam integer SEEN_ACCEPT = 15;
localparam integer SEEN_AMO = 16;
localparam integer SEEN_W = 17;
/* verilator lint_on UNUSEDPARAM */
