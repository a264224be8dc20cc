// APB register block

module apl_regs #(
    parameter integer NUM_SLICES = 8,
    parameter integer SETS = 2048,
    parameter integer STASH_EN = 1,
    parameter integer ECC_EN = 1,
    parameter integer QUOTA_EN = 1
) (
    clk,
    rst_n,
    s_apb_psel,
    s_apb_penable,
    s_apb_pwrite,
    s_apb_paddr,
    s_apb_pwdata,
    s_apb_pstrb,
    s_apb_pprot,
    s_apb_prdata,
    s_apb_pready,
    s_apb_pslverr,
    cfg_hart_part_o,
    cfg_quota_o,
    irq_o
);

  `include "apl_cfg.vh"

  localparam integer APB_STRB_W = APB_DATA_W / 8;
  localparam integer APB_PROT_W = 3;

  input wire clk;
  input wire rst_n;

  // APB4 slave
  input wire s_apb_psel;
  input wire s_apb_penable;
  input wire s_apb_pwrite;
  input wire [APB_ADDR_W-1:0] s_apb_paddr;
  input wire [APB_DATA_W-1:0] s_apb_pwdata;
  input wire [APB_STRB_W-1:0] s_apb_pstrb;
  // Protection attributes do not change any access
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [APB_PROT_W-1:0] s_apb_pprot;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [APB_DATA_W-1:0] s_apb_prdata;
  output wire s_apb_pready;
  output wire s_apb_pslverr;

  // Configuration to every slice
  output wire [NUM_HARTS*PART_W-1:0] cfg_hart_part_o;
  output wire [NUM_PARTS*TRK_W-1:0] cfg_quota_o;

  output wire irq_o;

  // Register addresses
  localparam [APB_ADDR_W-1:0] RG_ADDR_ID = 16'h0000;
  localparam [APB_ADDR_W-1:0] RG_ADDR_VERSION = 16'h0004;
  localparam [APB_ADDR_W-1:0] RG_ADDR_CONFIG0 = 16'h0008;
  localparam [APB_ADDR_W-1:0] RG_ADDR_CONFIG1 = 16'h000C;
  localparam [APB_ADDR_W-1:0] RG_ADDR_OPTIONS = 16'h0010;
  localparam [APB_ADDR_W-1:0] RG_ADDR_HART_PART = 16'h0100;
  localparam [APB_ADDR_W-1:0] RG_ADDR_QUOTA = 16'h0200;

  // Register arrays, indexed by word address bits above the byte offset
  localparam integer RG_BYTE_W = 2;
  localparam integer HARTS_PER_REG = 8;
  localparam integer HART_FIELD_W = 4;
  localparam integer HART_PART_IDX_W = 2;
  localparam integer QUOTA_IDX_W = 3;

  // Fixed values
  localparam [APB_DATA_W-1:0] RG_ID_VALUE = 32'h41504C4C;
  localparam [APB_DATA_W-1:0] RG_VERSION_VALUE = 32'h00010000;
  localparam [7:0] CFG_SLICES = NUM_SLICES[7:0];
  localparam [7:0] CFG_WAYS = NUM_WAYS[7:0];
  localparam [7:0] CFG_TRACKERS = NUM_TRK[7:0];
  localparam [7:0] CFG_WBB = NUM_WBB[7:0];
  localparam [15:0] CFG_SETS = SETS[15:0];
  localparam [7:0] CFG_HARTS = NUM_HARTS[7:0];
  localparam [7:0] CFG_PARTS = NUM_PARTS[7:0];
  localparam [APB_DATA_W-1:0] RG_CONFIG0_VALUE = {CFG_WBB, CFG_TRACKERS, CFG_WAYS, CFG_SLICES};
  localparam [APB_DATA_W-1:0] RG_CONFIG1_VALUE = {CFG_PARTS, CFG_HARTS, CFG_SETS};
  localparam [APB_DATA_W-1:0] RG_OPTIONS_VALUE = {29'd0, QUOTA_EN != 0, ECC_EN != 0, STASH_EN != 0};

  localparam [TRK_W-1:0] QUOTA_RESET = NUM_TRK[TRK_W-1:0];
  localparam [APB_DATA_W-1:0] QUOTA_MIN = 1;
  localparam [APB_DATA_W-1:0] QUOTA_MAX = NUM_TRK;

  reg rg_ready_q;
  reg rg_slverr_q;
  reg [APB_DATA_W-1:0] rg_prdata_q;
  reg [NUM_HARTS*PART_W-1:0] rg_hart_part_q;
  reg [NUM_PARTS*TRK_W-1:0] rg_quota_q;

  wire rg_capture;
  wire rg_complete;
  wire rg_write_commit;
  wire rg_aligned;
  wire rg_hit_hart_part;
  wire rg_hit_quota;
  wire [HART_PART_IDX_W-1:0] rg_hart_part_idx;
  wire [QUOTA_IDX_W-1:0] rg_quota_idx;
  wire [APB_DATA_W-1:0] rg_strb_mask;
  reg [APB_DATA_W-1:0] rg_hart_part_word;
  wire [APB_DATA_W-1:0] rg_quota_word;
  wire [APB_DATA_W-1:0] rg_hart_part_merged;
  wire [APB_DATA_W-1:0] rg_quota_merged;
  wire rg_quota_legal;
  reg rg_read_ok;
  reg rg_write_ok;
  reg [APB_DATA_W-1:0] rg_read_data;
  integer k;

  // Decode the address
  assign rg_aligned = (s_apb_paddr[RG_BYTE_W-1:0] == {RG_BYTE_W{1'b0}});
  assign rg_hit_hart_part = rg_aligned &&
      (s_apb_paddr[APB_ADDR_W-1:RG_BYTE_W+HART_PART_IDX_W] ==
       RG_ADDR_HART_PART[APB_ADDR_W-1:RG_BYTE_W+HART_PART_IDX_W]);
  assign rg_hit_quota = rg_aligned &&
      (s_apb_paddr[APB_ADDR_W-1:RG_BYTE_W+QUOTA_IDX_W] ==
       RG_ADDR_QUOTA[APB_ADDR_W-1:RG_BYTE_W+QUOTA_IDX_W]);
  assign rg_hart_part_idx = s_apb_paddr[RG_BYTE_W+:HART_PART_IDX_W];
  assign rg_quota_idx = s_apb_paddr[RG_BYTE_W+:QUOTA_IDX_W];

  // Assemble the current words of the array registers
  always @(*) begin
    rg_hart_part_word = {APB_DATA_W{1'b0}};
    for (k = 0; k < HARTS_PER_REG; k = k + 1) begin
      rg_hart_part_word[k*HART_FIELD_W+:PART_W] =
          rg_hart_part_q[(rg_hart_part_idx*HARTS_PER_REG+k)*PART_W+:PART_W];
    end
  end

  assign rg_quota_word = {{(APB_DATA_W - TRK_W) {1'b0}}, rg_quota_q[rg_quota_idx*TRK_W+:TRK_W]};

  // Merge the strobed bytes into the old word
  genvar lane;
  generate
    for (lane = 0; lane < APB_STRB_W; lane = lane + 1) begin : g_strb
      assign rg_strb_mask[lane*8+:8] = {8{s_apb_pstrb[lane]}};
    end
  endgenerate

  assign rg_hart_part_merged = (rg_hart_part_word & ~rg_strb_mask) | (s_apb_pwdata & rg_strb_mask);
  assign rg_quota_merged = (rg_quota_word & ~rg_strb_mask) | (s_apb_pwdata & rg_strb_mask);
  assign rg_quota_legal = (rg_quota_merged >= QUOTA_MIN) && (rg_quota_merged <= QUOTA_MAX);

  // Select read data and judge the access
  always @(*) begin
    rg_read_ok   = 1'b1;
    rg_write_ok  = 1'b0;
    rg_read_data = {APB_DATA_W{1'b0}};
    if (rg_hit_hart_part) begin
      rg_write_ok  = 1'b1;
      rg_read_data = rg_hart_part_word;
    end else if (rg_hit_quota) begin
      rg_write_ok  = rg_quota_legal;
      rg_read_data = rg_quota_word;
    end else begin
      case (s_apb_paddr)
        RG_ADDR_ID:      rg_read_data = RG_ID_VALUE;
        RG_ADDR_VERSION: rg_read_data = RG_VERSION_VALUE;
        RG_ADDR_CONFIG0: rg_read_data = RG_CONFIG0_VALUE;
        RG_ADDR_CONFIG1: rg_read_data = RG_CONFIG1_VALUE;
        RG_ADDR_OPTIONS: rg_read_data = RG_OPTIONS_VALUE;
        default:         rg_read_ok = 1'b0;
      endcase
    end
  end

  // Judge the transfer in its first cycle out of reset, normally the setup cycle, and answer
  // from registers. A transfer that began in reset waits until the cycle after reset ends.
  assign rg_capture  = s_apb_psel && !rg_ready_q;
  assign rg_complete = s_apb_psel && s_apb_penable && rg_ready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_ready_q  <= 1'b0;
      rg_slverr_q <= 1'b0;
      rg_prdata_q <= {APB_DATA_W{1'b0}};
    end else begin
      rg_ready_q <= s_apb_psel && !rg_complete;
      if (rg_capture) begin
        rg_slverr_q <= s_apb_pwrite ? !rg_write_ok : !rg_read_ok;
        rg_prdata_q <= (!s_apb_pwrite && rg_read_ok) ? rg_read_data : {APB_DATA_W{1'b0}};
      end
    end
  end

  assign s_apb_pready = rg_ready_q;
  assign s_apb_pslverr = rg_slverr_q;
  assign s_apb_prdata = rg_prdata_q;

  // Write in the last access cycle
  assign rg_write_commit = rg_complete && s_apb_pwrite && !rg_slverr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_hart_part_q <= {(NUM_HARTS * PART_W) {1'b0}};
    end else if (rg_write_commit && rg_hit_hart_part) begin
      for (k = 0; k < HARTS_PER_REG; k = k + 1) begin
        rg_hart_part_q[(rg_hart_part_idx*HARTS_PER_REG+k)*PART_W+:PART_W] <=
            rg_hart_part_merged[k*HART_FIELD_W+:PART_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_quota_q <= {NUM_PARTS{QUOTA_RESET}};
    end else if (rg_write_commit && rg_hit_quota) begin
      rg_quota_q[rg_quota_idx*TRK_W+:TRK_W] <= rg_quota_merged[TRK_W-1:0];
    end
  end

  assign cfg_hart_part_o = rg_hart_part_q;
  assign cfg_quota_o = rg_quota_q;

  // No error source reports to the register block yet, so the interrupt stays low
  assign irq_o = 1'b0;

endmodule
