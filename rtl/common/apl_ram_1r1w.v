// One-read one-write RAM wrapper

module apl_ram_1r1w #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 32,
    parameter integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              re_i,
    input  wire [ADDR_W-1:0] raddr_i,
    output wire [ WIDTH-1:0] rdata_o,
    input  wire              we_i,
    input  wire [ADDR_W-1:0] waddr_i,
    input  wire [ WIDTH-1:0] wdata_i
);

  localparam integer FLOP_MAX_BITS = 4096;

  genvar entry;

  generate
    if (WIDTH * DEPTH <= FLOP_MAX_BITS) begin : g_flop

      // Flops return the old data on a read of the address being written
      reg  [WIDTH-1:0] ram_store_q [0:DEPTH-1];
      reg  [WIDTH-1:0] ram_rdata_q;
      wire [WIDTH-1:0] ram_read;

      always @(posedge clk) begin
        if (we_i) begin
          ram_store_q[waddr_i] <= wdata_i;
        end
      end

      // Read, padding the mux so that no address reads past the end
      if (DEPTH == (1 << ADDR_W)) begin : g_full
        assign ram_read = ram_store_q[raddr_i];
      end else begin : g_padded
        wire [(1<<ADDR_W)*WIDTH-1:0] ram_flat;

        for (entry = 0; entry < (1 << ADDR_W); entry = entry + 1) begin : g_entry
          if (entry < DEPTH) begin : g_used
            assign ram_flat[entry*WIDTH+:WIDTH] = ram_store_q[entry];
          end else begin : g_pad
            assign ram_flat[entry*WIDTH+:WIDTH] = {WIDTH{1'b0}};
          end
        end

        assign ram_read = ram_flat[raddr_i*WIDTH+:WIDTH];
      end

      always @(posedge clk) begin
        if (re_i) begin
          ram_rdata_q <= ram_read;
        end
      end

      assign rdata_o = ram_rdata_q;

    end else begin : g_macro

      // Read data is valid in the cycle after a read and undefined otherwise,
      // and a read of the address written in the same cycle is undefined.
      // Define APL_SYNTH_MACROS to tile the ASAP7 fakeregfile macros (synthesis,
      // or simulation with the macro models in rtl/sim). Without it a plain
      // behavioral array stands in, for simulation only.
`ifdef APL_SYNTH_MACROS

      // Pick the macro by depth and tile columns, with macro rows past 128 entries
      localparam integer MACRO_DEPTH = (DEPTH <= 32) ? 32 : ((DEPTH <= 64) ? 64 : 128);
      localparam integer MACRO_AW = $clog2(MACRO_DEPTH);
      localparam integer MACRO_W = (MACRO_DEPTH == 32) ? 46 : 64;
      localparam integer COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
      localparam integer PAD_W = COLS * MACRO_W;
      localparam integer ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

      wire [           PAD_W-1:0] ram_wdata_pad;
      wire [        MACRO_AW-1:0] ram_macro_raddr;
      wire [        MACRO_AW-1:0] ram_macro_waddr;
      wire [           ROW_W-1:0] ram_rrow;
      wire [           ROW_W-1:0] ram_wrow;
      wire [(1<<ROW_W)*PAD_W-1:0] ram_row_rdata;
      reg  [           ROW_W-1:0] ram_read_row_q;

      assign ram_wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, wdata_i};

      // Split addresses into macro row and macro address
      if (ADDR_W > MACRO_AW) begin : g_rows
        assign ram_macro_raddr = raddr_i[MACRO_AW-1:0];
        assign ram_macro_waddr = waddr_i[MACRO_AW-1:0];
        assign ram_rrow = raddr_i[ADDR_W-1:MACRO_AW];
        assign ram_wrow = waddr_i[ADDR_W-1:MACRO_AW];
      end else begin : g_one_row
        assign ram_macro_raddr = {{(MACRO_AW - ADDR_W) {1'b0}}, raddr_i};
        assign ram_macro_waddr = {{(MACRO_AW - ADDR_W) {1'b0}}, waddr_i};
        assign ram_rrow = {ROW_W{1'b0}};
        assign ram_wrow = {ROW_W{1'b0}};
      end

      // Remember which macro row answers the read
      always @(posedge clk) begin
        if (re_i) begin
          ram_read_row_q <= ram_rrow;
        end
      end

      assign rdata_o = ram_row_rdata[ram_read_row_q*PAD_W+:WIDTH];

      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire ram_ren;
        wire ram_wen;

        assign ram_ren = re_i && (ram_rrow == row);
        assign ram_wen = we_i && (ram_wrow == row);

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          if (MACRO_DEPTH == 32) begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (ram_ren),
                .wen_in   (ram_wen),
                .raddr_in (ram_macro_raddr),
                .waddr_in (ram_macro_waddr),
                .wdata_in (ram_wdata_pad[col*MACRO_W+:MACRO_W]),
                .wmask_in ({MACRO_W{1'b1}}),
                .rdata_out(ram_row_rdata[row*PAD_W+col*MACRO_W+:MACRO_W])
            );
          end else if (MACRO_DEPTH == 64) begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (ram_ren),
                .wen_in   (ram_wen),
                .raddr_in (ram_macro_raddr),
                .waddr_in (ram_macro_waddr),
                .wdata_in (ram_wdata_pad[col*MACRO_W+:MACRO_W]),
                .wmask_in ({MACRO_W{1'b1}}),
                .rdata_out(ram_row_rdata[row*PAD_W+col*MACRO_W+:MACRO_W])
            );
          end else begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (ram_ren),
                .wen_in   (ram_wen),
                .raddr_in (ram_macro_raddr),
                .waddr_in (ram_macro_waddr),
                .wdata_in (ram_wdata_pad[col*MACRO_W+:MACRO_W]),
                .wmask_in ({MACRO_W{1'b1}}),
                .rdata_out(ram_row_rdata[row*PAD_W+col*MACRO_W+:MACRO_W])
            );
          end
        end
      end

      // Pad the read mux past the last macro row
      for (row = ROWS; row < (1 << ROW_W); row = row + 1) begin : g_pad_row
        assign ram_row_rdata[row*PAD_W+:PAD_W] = {PAD_W{1'b0}};
      end

`else

      // Behavioral model, a read of the address being written returns X
      reg [WIDTH-1:0] ram_store_q [0:DEPTH-1];
      reg [WIDTH-1:0] ram_rdata_q;

      always @(posedge clk) begin
        if (we_i) begin
          ram_store_q[waddr_i] <= wdata_i;
        end
        if (re_i) begin
          if (we_i && (waddr_i == raddr_i)) begin
            ram_rdata_q <= {WIDTH{1'bx}};
          end else begin
            ram_rdata_q <= ram_store_q[raddr_i];
          end
        end
      end

      assign rdata_o = ram_rdata_q;

`endif
    end
  endgenerate

endmodule
