// Internal operation, job and completion formats

// Shared by every unit, so most modules use only part of it
/* verilator lint_off UNUSEDPARAM */

// Pipeline operation kinds
localparam integer OPK_W = 3;
localparam [OPK_W-1:0] OPK_NEW = 3'd0;
localparam [OPK_W-1:0] OPK_REPLAY = 3'd1;
localparam [OPK_W-1:0] OPK_DIRUPD = 3'd2;
localparam [OPK_W-1:0] OPK_INIT = 3'd3;
localparam [OPK_W-1:0] OPK_WALK = 3'd4;

// Pipeline operation fields
localparam integer OPF_KIND_LSB = 0;
localparam integer OPF_OP_LSB = OPF_KIND_LSB + OPK_W;
localparam integer OPF_HART_LSB = OPF_OP_LSB + REQ_OP_W;
localparam integer OPF_TXN_LSB = OPF_HART_LSB + HART_W;
localparam integer OPF_LINE_LSB = OPF_TXN_LSB + TXN_W;
localparam integer OPF_GRANTED_LSB = OPF_LINE_LSB + LINE_W;
localparam integer OPF_TARGET_LSB = OPF_GRANTED_LSB + 1;
localparam integer OPF_PART_LSB = OPF_TARGET_LSB + HART_W;
localparam integer OPF_APART_LSB = OPF_PART_LSB + PART_W;
localparam integer OPF_MASK_LSB = OPF_APART_LSB + PART_W;
localparam integer OPF_TRK_LSB = OPF_MASK_LSB + MASK_W;
localparam integer OPF_WAY_LSB = OPF_TRK_LSB + TRK_W;
localparam integer OPF_DSTATE_LSB = OPF_WAY_LSB + WAY_W;
localparam integer OPF_DSHARERS_LSB = OPF_DSTATE_LSB + HST_W;
localparam integer OP_W = OPF_DSHARERS_LSB + NUM_HARTS;

// Tracker start modes
localparam integer STM_W = 3;
localparam [STM_W-1:0] STM_ACTIVE = 3'd0;
localparam [STM_W-1:0] STM_WAIT_LINE = 3'd1;
localparam [STM_W-1:0] STM_WAIT_SET = 3'd2;
localparam [STM_W-1:0] STM_WAIT_WBB = 3'd3;
localparam [STM_W-1:0] STM_DONE = 3'd4;
localparam [STM_W-1:0] STM_UPDATED = 3'd5;

// Data sources of a plan
localparam integer SRC_W = 2;
localparam [SRC_W-1:0] SRC_NONE = 2'd0;
localparam [SRC_W-1:0] SRC_ARRAY = 2'd1;
localparam [SRC_W-1:0] SRC_MEM = 2'd2;
localparam [SRC_W-1:0] SRC_FWD = 2'd3;

// Home response kinds of a plan
localparam integer RK_W = 2;
localparam [RK_W-1:0] RK_NONE = 2'd0;
localparam [RK_W-1:0] RK_COMP = 2'd1;
localparam [RK_W-1:0] RK_COMP_DATA = 2'd2;
// Answered by the atomic job with AtomicData
localparam [RK_W-1:0] RK_ATOMIC = 2'd3;

// Tracker start fields
localparam integer STF_TRK_LSB = 0;
localparam integer STF_MODE_LSB = STF_TRK_LSB + TRK_W;
localparam integer STF_HOLDER_LSB = STF_MODE_LSB + STM_W;
localparam integer STF_OP_LSB = STF_HOLDER_LSB + TRK_W;
localparam integer STF_HART_LSB = STF_OP_LSB + REQ_OP_W;
localparam integer STF_TXN_LSB = STF_HART_LSB + HART_W;
localparam integer STF_LINE_LSB = STF_TXN_LSB + TXN_W;
localparam integer STF_GRANTED_LSB = STF_LINE_LSB + LINE_W;
localparam integer STF_TARGET_LSB = STF_GRANTED_LSB + 1;
localparam integer STF_PART_LSB = STF_TARGET_LSB + HART_W;
localparam integer STF_APART_LSB = STF_PART_LSB + PART_W;
localparam integer STF_MASK_LSB = STF_APART_LSB + PART_W;
localparam integer STF_HIT_LSB = STF_MASK_LSB + MASK_W;
localparam integer STF_ALLOC_LSB = STF_HIT_LSB + 1;
localparam integer STF_WAY_LSB = STF_ALLOC_LSB + 1;
localparam integer STF_OSTATE_LSB = STF_WAY_LSB + WAY_W;
localparam integer STF_OSHARERS_LSB = STF_OSTATE_LSB + HST_W;
localparam integer STF_NSTATE_LSB = STF_OSHARERS_LSB + NUM_HARTS;
localparam integer STF_NSHARERS_LSB = STF_NSTATE_LSB + HST_W;
localparam integer STF_SNP_VALID_LSB = STF_NSHARERS_LSB + NUM_HARTS;
localparam integer STF_SNP_OP_LSB = STF_SNP_VALID_LSB + 1;
localparam integer STF_SNP_HARTS_LSB = STF_SNP_OP_LSB + SNP_OP_W;
localparam integer STF_SRC_LSB = STF_SNP_HARTS_LSB + NUM_HARTS;
localparam integer STF_PULL_LSB = STF_SRC_LSB + SRC_W;
localparam integer STF_RESP_LSB = STF_PULL_LSB + 1;
localparam integer STF_GRANT_LSB = STF_RESP_LSB + RK_W;
localparam integer STF_ACK_LSB = STF_GRANT_LSB + GRANT_W;
localparam integer STF_WB_LSB = STF_ACK_LSB + 1;
localparam integer STF_FLUSH_WAIT_LSB = STF_WB_LSB + 1;
localparam integer STF_ERR_LSB = STF_FLUSH_WAIT_LSB + 1;
localparam integer STF_DEPOSIT_LSB = STF_ERR_LSB + 1;
localparam integer STF_VIC_VALID_LSB = STF_DEPOSIT_LSB + 1;
localparam integer STF_VIC_LINE_LSB = STF_VIC_VALID_LSB + 1;
localparam integer STF_VIC_STATE_LSB = STF_VIC_LINE_LSB + LINE_W;
localparam integer STF_VIC_SHARERS_LSB = STF_VIC_STATE_LSB + HST_W;
localparam integer STF_WBB_VALID_LSB = STF_VIC_SHARERS_LSB + NUM_HARTS;
localparam integer STF_WBB_LSB = STF_WBB_VALID_LSB + 1;
localparam integer START_W = STF_WBB_LSB + WBB_W;

// Data job kinds
localparam integer DJK_W = 4;
localparam [DJK_W-1:0] DJK_RD_HART = 4'd0;
localparam [DJK_W-1:0] DJK_RD_WBB = 4'd1;
localparam [DJK_W-1:0] DJK_EXP_ARRAY = 4'd2;
localparam [DJK_W-1:0] DJK_EXP_WBB = 4'd3;
localparam [DJK_W-1:0] DJK_EXP_FILL = 4'd4;
// Clear a tracker's writeback destination that will get no data
localparam [DJK_W-1:0] DJK_DROP_WBB = 4'd5;
// Clear a tracker's array destination that will get no data
localparam [DJK_W-1:0] DJK_DROP_ARRAY = 4'd6;
// Take a tracker's atomic operand into the operand store
localparam [DJK_W-1:0] DJK_EXP_AMO = 4'd7;
// Read, update and write the beat of an atomic, and send AtomicData
localparam [DJK_W-1:0] DJK_AMO = 4'd8;

// Data job fields
localparam integer DJF_KIND_LSB = 0;
localparam integer DJF_TRK_LSB = DJF_KIND_LSB + DJK_W;
localparam integer DJF_LINE_LSB = DJF_TRK_LSB + TRK_W;
localparam integer DJF_WAY_LSB = DJF_LINE_LSB + LINE_W;
localparam integer DJF_HART_LSB = DJF_WAY_LSB + WAY_W;
localparam integer DJF_TXN_LSB = DJF_HART_LSB + HART_W;
localparam integer DJF_GRANT_LSB = DJF_TXN_LSB + TXN_W;
localparam integer DJF_ERR_LSB = DJF_GRANT_LSB + GRANT_W;
localparam integer DJF_WBB_LSB = DJF_ERR_LSB + 1;
localparam integer DJF_TO_HART_LSB = DJF_WBB_LSB + WBB_W;
localparam integer DJF_TO_ARRAY_LSB = DJF_TO_HART_LSB + 1;
// An array expectation that also waits for WriteData from the job's hart
localparam integer DJF_PULL_LSB = DJF_TO_ARRAY_LSB + 1;
localparam integer DJOB_W = DJF_PULL_LSB + 1;

// Data completion fields (kind repeats the job kind)
localparam integer DDF_KIND_LSB = 0;
localparam integer DDF_TRK_LSB = DDF_KIND_LSB + DJK_W;
localparam integer DDF_ERR_LSB = DDF_TRK_LSB + TRK_W;
localparam integer DDONE_W = DDF_ERR_LSB + 1;

// Atomic attribute fields, written by decode into the operand store of the tracker
localparam integer AMF_OP_LSB = 0;
localparam integer AMF_SIZE_LSB = AMF_OP_LSB + AMO_OP_W;
localparam integer AMF_OFFSET_LSB = AMF_SIZE_LSB + AMO_SIZE_W;
localparam integer AMO_ATTR_W = AMF_OFFSET_LSB + LINE_OFFSET_W;

// Snoop data response fields, sent when both beats are stored
localparam integer DRF_TRK_LSB = 0;
localparam integer DRF_HART_LSB = DRF_TRK_LSB + TRK_W;
localparam integer DRF_STATE_LSB = DRF_HART_LSB + HART_W;
localparam integer DRF_DIRTY_LSB = DRF_STATE_LSB + 1;
localparam integer DRF_FWD_LSB = DRF_DIRTY_LSB + 1;
localparam integer DRF_TAKE_LSB = DRF_FWD_LSB + 1;
localparam integer DRSP_W = DRF_TAKE_LSB + 1;

// Inbound RSP event fields
localparam integer REF_OP_LSB = 0;
localparam integer REF_HART_LSB = REF_OP_LSB + RSPI_OP_W;
localparam integer REF_TRK_LSB = REF_HART_LSB + HART_W;
localparam integer REF_STATE_LSB = REF_TRK_LSB + TRK_W;
localparam integer REF_FWD_LSB = REF_STATE_LSB + 1;
localparam integer REF_ELIG_LSB = REF_FWD_LSB + 1;
localparam integer REVT_W = REF_ELIG_LSB + 1;

// Snoop job fields
localparam integer SJF_TRK_LSB = 0;
localparam integer SJF_OP_LSB = SJF_TRK_LSB + TRK_W;
localparam integer SJF_LINE_LSB = SJF_OP_LSB + SNP_OP_W;
localparam integer SJF_HARTS_LSB = SJF_LINE_LSB + LINE_W;
localparam integer SJF_FWD_HART_LSB = SJF_HARTS_LSB + NUM_HARTS;
localparam integer SJF_FWD_TXN_LSB = SJF_FWD_HART_LSB + HART_W;
localparam integer SJOB_W = SJF_FWD_TXN_LSB + TXN_W;

// Snoop job sources
localparam integer SJS_W = 2;
localparam [SJS_W-1:0] SJS_TRK = 2'd0;
localparam [SJS_W-1:0] SJS_EVICT = 2'd1;
localparam [SJS_W-1:0] SJS_STASH = 2'd2;

// Snoop completion fields
localparam integer SDF_TRK_LSB = 0;
localparam integer SDF_SRC_LSB = SDF_TRK_LSB + TRK_W;
localparam integer SDF_IMASK_LSB = SDF_SRC_LSB + SJS_W;
localparam integer SDF_FWD_LSB = SDF_IMASK_LSB + NUM_HARTS;
localparam integer SDF_DATA_LSB = SDF_FWD_LSB + 1;
localparam integer SDF_DIRTY_LSB = SDF_DATA_LSB + 1;
localparam integer SDONE_W = SDF_DIRTY_LSB + 1;

// Memory job kinds
localparam integer MJK_W = 2;
localparam [MJK_W-1:0] MJK_READ = 2'd0;
localparam [MJK_W-1:0] MJK_FLUSH_WAIT = 2'd1;
localparam [MJK_W-1:0] MJK_CANCEL = 2'd2;
localparam [MJK_W-1:0] MJK_POISON = 2'd3;

// Memory job fields
localparam integer MJF_KIND_LSB = 0;
localparam integer MJF_TRK_LSB = MJF_KIND_LSB + MJK_W;
localparam integer MJF_LINE_LSB = MJF_TRK_LSB + TRK_W;
localparam integer MJF_WBB_LSB = MJF_LINE_LSB + LINE_W;
localparam integer MJOB_W = MJF_WBB_LSB + WBB_W;

// Memory completion fields (kind repeats the job kind). A completion with wait set tells the
// tracker to hold the job until a write of its line retires, then send it again.
localparam integer MDF_KIND_LSB = 0;
localparam integer MDF_TRK_LSB = MDF_KIND_LSB + MJK_W;
localparam integer MDF_ERR_LSB = MDF_TRK_LSB + TRK_W;
localparam integer MDF_WAIT_LSB = MDF_ERR_LSB + 1;
localparam integer MDONE_W = MDF_WAIT_LSB + 1;

// Fill beat fields (memory port to data array)
localparam integer FLF_TRK_LSB = 0;
localparam integer FLF_BEAT_LSB = FLF_TRK_LSB + TRK_W;
localparam integer FLF_ERR_LSB = FLF_BEAT_LSB + BEAT_W;
localparam integer FLF_DATA_LSB = FLF_ERR_LSB + 1;
localparam integer FILL_W = FLF_DATA_LSB + DATA_W;

// Writeback buffer write fields (data array to memory port)
localparam integer WBF_WBB_LSB = 0;
localparam integer WBF_BEAT_LSB = WBF_WBB_LSB + WBB_W;
localparam integer WBF_POISON_LSB = WBF_BEAT_LSB + BEAT_W;
localparam integer WBF_DATA_LSB = WBF_POISON_LSB + 1;
localparam integer WBW_W = WBF_DATA_LSB + DATA_W;

// Eviction completion kinds
localparam integer EDK_W = 1;
localparam [EDK_W-1:0] EDK_SAFE = 1'd0;
localparam [EDK_W-1:0] EDK_DONE = 1'd1;

// Eviction completion fields
localparam integer EDF_KIND_LSB = 0;
localparam integer EDF_TRK_LSB = EDF_KIND_LSB + EDK_W;
localparam integer EDONE_W = EDF_TRK_LSB + TRK_W;

// Stash offer completion, sent to the trackers on the snoop completion stream
// with source SJS_STASH. Its tracker and source fields sit where a snoop
// completion has them, and the rest of the word is zero.
localparam integer XDF_TRK_LSB = SDF_TRK_LSB;
localparam integer XDF_SRC_LSB = SDF_SRC_LSB;
localparam integer XDF_ACCEPT_LSB = SDF_SRC_LSB + SJS_W;
localparam integer XDONE_W = SDONE_W;

// A stash offer job uses the snoop job format, with op SNP_STASH_OFFER and
// the target alone in the hart vector. It gets no snoop completion.
/* verilator lint_on UNUSEDPARAM */
