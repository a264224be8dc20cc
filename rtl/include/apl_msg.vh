// Mesh flit formats and opcodes

// Shared by every unit, so most modules use only part of it
/* verilator lint_off UNUSEDPARAM */

// REQ opcodes
localparam integer REQ_OP_W = 4;
localparam [REQ_OP_W-1:0] REQ_READ_SHARED = 4'd0;
localparam [REQ_OP_W-1:0] REQ_READ_UNIQUE = 4'd1;
localparam [REQ_OP_W-1:0] REQ_CLEAN_UNIQUE = 4'd2;
localparam [REQ_OP_W-1:0] REQ_WRITE_BACK = 4'd3;
localparam [REQ_OP_W-1:0] REQ_EVICT_CLEAN = 4'd4;
localparam [REQ_OP_W-1:0] REQ_CLEAN_SHARED = 4'd5;
localparam [REQ_OP_W-1:0] REQ_CLEAN_INVALID = 4'd6;
localparam [REQ_OP_W-1:0] REQ_MAKE_INVALID = 4'd7;
localparam [REQ_OP_W-1:0] REQ_STASH = 4'd8;
localparam [REQ_OP_W-1:0] REQ_MASK_UPDATE = 4'd9;
localparam [REQ_OP_W-1:0] REQ_ATOMIC = 4'd10;

// Atomic operations
localparam integer AMO_OP_W = 4;
localparam [AMO_OP_W-1:0] AMO_SWAP = 4'd0;
localparam [AMO_OP_W-1:0] AMO_ADD = 4'd1;
localparam [AMO_OP_W-1:0] AMO_AND = 4'd2;
localparam [AMO_OP_W-1:0] AMO_OR = 4'd3;
localparam [AMO_OP_W-1:0] AMO_XOR = 4'd4;
localparam [AMO_OP_W-1:0] AMO_MIN = 4'd5;
localparam [AMO_OP_W-1:0] AMO_MAX = 4'd6;
localparam [AMO_OP_W-1:0] AMO_MINU = 4'd7;
localparam [AMO_OP_W-1:0] AMO_MAXU = 4'd8;

// Atomic sizes, as log2 of the byte count; 0 and 1 are reserved
localparam integer AMO_SIZE_W = 2;
localparam [AMO_SIZE_W-1:0] AMO_SIZE_4 = 2'd2;
localparam [AMO_SIZE_W-1:0] AMO_SIZE_8 = 2'd3;

// REQ flit fields
localparam integer REQF_OP_LSB = 0;
localparam integer REQF_HART_LSB = REQF_OP_LSB + REQ_OP_W;
localparam integer REQF_TXN_LSB = REQF_HART_LSB + HART_W;
localparam integer REQF_LINE_LSB = REQF_TXN_LSB + TXN_W;
localparam integer REQF_GRANTED_LSB = REQF_LINE_LSB + LINE_W;
localparam integer REQF_TARGET_LSB = REQF_GRANTED_LSB + 1;
localparam integer REQF_MASK_LSB = REQF_TARGET_LSB + HART_W;
localparam integer REQF_AMO_OP_LSB = REQF_MASK_LSB + MASK_W;
localparam integer REQF_AMO_SIZE_LSB = REQF_AMO_OP_LSB + AMO_OP_W;
localparam integer REQF_AMO_OFFSET_LSB = REQF_AMO_SIZE_LSB + AMO_SIZE_W;
localparam integer REQ_FLIT_W = REQF_AMO_OFFSET_LSB + LINE_OFFSET_W;

// SNP opcodes
localparam integer SNP_OP_W = 3;
localparam [SNP_OP_W-1:0] SNP_SHARED_FWD = 3'd0;
localparam [SNP_OP_W-1:0] SNP_UNIQUE_FWD = 3'd1;
localparam [SNP_OP_W-1:0] SNP_INVALID = 3'd2;
localparam [SNP_OP_W-1:0] SNP_CLEAN = 3'd3;
localparam [SNP_OP_W-1:0] SNP_MAKE_INVALID = 3'd4;
localparam [SNP_OP_W-1:0] SNP_STASH_OFFER = 3'd5;

// SNP flit fields
localparam integer SNPF_OP_LSB = 0;
localparam integer SNPF_HART_LSB = SNPF_OP_LSB + SNP_OP_W;
localparam integer SNPF_TRK_LSB = SNPF_HART_LSB + HART_W;
localparam integer SNPF_LINE_LSB = SNPF_TRK_LSB + TRK_W;
localparam integer SNPF_FWD_HART_LSB = SNPF_LINE_LSB + LINE_W;
localparam integer SNPF_FWD_TXN_LSB = SNPF_FWD_HART_LSB + HART_W;
localparam integer SNP_FLIT_W = SNPF_FWD_TXN_LSB + TXN_W;

// RSP in opcodes
localparam integer RSPI_OP_W = 2;
localparam [RSPI_OP_W-1:0] RSPI_SNP_RESP = 2'd0;
localparam [RSPI_OP_W-1:0] RSPI_COMP_ACK = 2'd1;
localparam [RSPI_OP_W-1:0] RSPI_STASH_ACCEPT = 2'd2;
localparam [RSPI_OP_W-1:0] RSPI_STASH_DECLINE = 2'd3;

// RSP in flit fields
localparam integer RSPIF_OP_LSB = 0;
localparam integer RSPIF_HART_LSB = RSPIF_OP_LSB + RSPI_OP_W;
localparam integer RSPIF_TRK_LSB = RSPIF_HART_LSB + HART_W;
localparam integer RSPIF_STATE_LSB = RSPIF_TRK_LSB + TRK_W;
localparam integer RSPIF_FWD_LSB = RSPIF_STATE_LSB + 1;
localparam integer RSPI_FLIT_W = RSPIF_FWD_LSB + 1;

// DAT in opcodes
localparam integer DATI_OP_W = 1;
localparam [DATI_OP_W-1:0] DATI_SNP_RESP_DATA = 1'd0;
localparam [DATI_OP_W-1:0] DATI_WRITE_DATA = 1'd1;

// DAT in flit fields
localparam integer DATIF_OP_LSB = 0;
localparam integer DATIF_HART_LSB = DATIF_OP_LSB + DATI_OP_W;
localparam integer DATIF_TRK_LSB = DATIF_HART_LSB + HART_W;
localparam integer DATIF_BEAT_LSB = DATIF_TRK_LSB + TRK_W;
localparam integer DATIF_STATE_LSB = DATIF_BEAT_LSB + BEAT_W;
localparam integer DATIF_DIRTY_LSB = DATIF_STATE_LSB + 1;
localparam integer DATIF_FWD_LSB = DATIF_DIRTY_LSB + 1;
localparam integer DATIF_DATA_LSB = DATIF_FWD_LSB + 1;
localparam integer DATI_FLIT_W = DATIF_DATA_LSB + DATA_W;

// RSP out opcodes
localparam integer RSPO_OP_W = 2;
localparam [RSPO_OP_W-1:0] RSPO_COMP = 2'd0;
localparam [RSPO_OP_W-1:0] RSPO_DATA_PULL = 2'd1;
localparam [RSPO_OP_W-1:0] RSPO_RETRY_ACK = 2'd2;
localparam [RSPO_OP_W-1:0] RSPO_CREDIT_GRANT = 2'd3;

// RSP out flit fields
localparam integer RSPOF_OP_LSB = 0;
localparam integer RSPOF_HART_LSB = RSPOF_OP_LSB + RSPO_OP_W;
localparam integer RSPOF_TXN_LSB = RSPOF_HART_LSB + HART_W;
localparam integer RSPOF_TRK_LSB = RSPOF_TXN_LSB + TXN_W;
localparam integer RSPOF_GRANT_LSB = RSPOF_TRK_LSB + TRK_W;
localparam integer RSPOF_ERR_LSB = RSPOF_GRANT_LSB + GRANT_W;
localparam integer RSPO_FLIT_W = RSPOF_ERR_LSB + 1;

// DAT out opcodes
localparam integer DATO_OP_W = 1;
localparam [DATO_OP_W-1:0] DATO_COMP_DATA = 1'd0;
localparam [DATO_OP_W-1:0] DATO_ATOMIC_DATA = 1'd1;

// DAT out flit fields
localparam integer DATOF_OP_LSB = 0;
localparam integer DATOF_HART_LSB = DATOF_OP_LSB + DATO_OP_W;
localparam integer DATOF_TXN_LSB = DATOF_HART_LSB + HART_W;
localparam integer DATOF_TRK_LSB = DATOF_TXN_LSB + TXN_W;
localparam integer DATOF_BEAT_LSB = DATOF_TRK_LSB + TRK_W;
localparam integer DATOF_GRANT_LSB = DATOF_BEAT_LSB + BEAT_W;
localparam integer DATOF_ERR_LSB = DATOF_GRANT_LSB + GRANT_W;
localparam integer DATOF_DATA_LSB = DATOF_ERR_LSB + 1;
localparam integer DATO_FLIT_W = DATOF_DATA_LSB + DATA_W;
/* verilator lint_on UNUSEDPARAM */
