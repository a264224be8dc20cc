// Single-port RAM wrapper

module apl_ram_sp #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 256,
    parameter integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              en_i,
    input  wire              we_i,
    input  wire [ADDR_W-1:0] addr_i,
    input  wire [ WIDTH-1:0] wdata_i,
    output wire [ WIDTH-1:0] rdata_o
);

  localparam integer FLOP_MAX_BITS = 4096;

  genvar entry;

  generate
    if (WIDTH * DEPTH <= FLOP_MAX_BITS) begin : g_flop

      reg  [WIDTH-1:0] ram_store_q [0:DEPTH-1];
      reg  [WIDTH-1:0] ram_rdata_q;
      wire [WIDTH-1:0] ram_read;

      // Write the array
      always @(posedge clk) begin
        if (en_i && we_i) begin
          ram_store_q[addr_i] <= wdata_i;
        end
      end

      // Read, padding the mux so that no address reads past the end
      if (DEPTH == (1 << ADDR_W)) begin : g_full
        assign ram_read = ram_store_q[addr_i];
      end else begin : g_padded
        wire [(1<<ADDR_W)*WIDTH-1:0] ram_flat;

        for (entry = 0; entry < (1 << ADDR_W); entry = entry + 1) begin : g_entry
          if (entry < DEPTH) begin : g_used
            assign ram_flat[entry*WIDTH+:WIDTH] = ram_store_q[entry];
          end else begin : g_pad
            assign ram_flat[entry*WIDTH+:WIDTH] = {WIDTH{1'b0}};
          end
        end

        assign ram_read = ram_flat[addr_i*WIDTH+:WIDTH];
      end

      always @(posedge clk) begin
        if (en_i && !we_i) begin
          ram_rdata_q <= ram_read;
        end
      end

      assign rdata_o = ram_rdata_q;

    end else begin : g_macro

      // Read data is valid in the cycle after a read and undefined otherwise.
      // Define APL_SYNTH_MACROS to tile the ASAP7 fakeram7 macros (synthesis,
      // or simulation with the macro models in rtl/sim). Without it a plain
      // behavioral array stands in, for simulation only.
`ifdef APL_SYNTH_MACROS

      // Pick the macro depth, then columns of 256 bits plus narrow 32-bit columns at depth 256
      localparam integer MACRO_DEPTH = (DEPTH <= 64) ? 64 : ((DEPTH <= 128) ? 128 : 256);
      localparam integer MACRO_AW = $clog2(MACRO_DEPTH);
      localparam integer WIDE_W = (MACRO_DEPTH == 128) ? 64 : 256;
      localparam integer NARROW_W = 32;
      localparam integer NARROW_MAX = 128;
      localparam integer REM_W = WIDTH % WIDE_W;
      localparam USE_NARROW = (MACRO_DEPTH == 256) && (REM_W != 0) && (REM_W <= NARROW_MAX);
      localparam integer WIDE_COLS = (WIDTH / WIDE_W) + ((REM_W != 0 && !USE_NARROW) ? 1 : 0);
      localparam integer NARROW_COLS = USE_NARROW ? ((REM_W + NARROW_W - 1) / NARROW_W) : 0;
      localparam integer PAD_W = WIDE_COLS * WIDE_W + NARROW_COLS * NARROW_W;
      localparam integer ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

      wire [   PAD_W-1:0] ram_wdata_pad;
      wire [MACRO_AW-1:0] ram_macro_addr;
      wire [   ROW_W-1:0] ram_row;
      wire [(1<<ROW_W)*PAD_W-1:0] ram_row_rdata;
      reg  [   ROW_W-1:0] ram_read_row_q;

      assign ram_wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, wdata_i};

      // Split the address into macro row and macro address
      if (ADDR_W > MACRO_AW) begin : g_rows
        assign ram_macro_addr = addr_i[MACRO_AW-1:0];
        assign ram_row = addr_i[ADDR_W-1:MACRO_AW];
      end else begin : g_one_row
        assign ram_macro_addr = {{(MACRO_AW - ADDR_W) {1'b0}}, addr_i};
        assign ram_row = {ROW_W{1'b0}};
      end

      // Remember which macro row answers the read
      always @(posedge clk) begin
        if (en_i && !we_i) begin
          ram_read_row_q <= ram_row;
        end
      end

      assign rdata_o = ram_row_rdata[ram_read_row_q*PAD_W+:WIDTH];

      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire ram_ce;

        assign ram_ce = en_i && (ram_row == row);

        for (col = 0; col < WIDE_COLS; col = col + 1) begin : g_wide
          if (MACRO_DEPTH == 256) begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (ram_ce),
                .we_in  (we_i),
                .addr_in(ram_macro_addr),
                .wd_in  (ram_wdata_pad[col*WIDE_W+:WIDE_W]),
                .rd_out (ram_row_rdata[row*PAD_W+col*WIDE_W+:WIDE_W])
            );
          end else if (MACRO_DEPTH == 128) begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (ram_ce),
                .we_in  (we_i),
                .addr_in(ram_macro_addr),
                .wd_in  (ram_wdata_pad[col*WIDE_W+:WIDE_W]),
                .rd_out (ram_row_rdata[row*PAD_W+col*WIDE_W+:WIDE_W])
            );
          end else begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (ram_ce),
                .we_in  (we_i),
                .addr_in(ram_macro_addr),
                .wd_in  (ram_wdata_pad[col*WIDE_W+:WIDE_W]),
                .rd_out (ram_row_rdata[row*PAD_W+col*WIDE_W+:WIDE_W])
            );
          end
        end

        for (col = 0; col < NARROW_COLS; col = col + 1) begin : g_narrow
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (ram_ce),
              .we_in  (we_i),
              .addr_in(ram_macro_addr),
              .wd_in  (ram_wdata_pad[WIDE_COLS*WIDE_W+col*NARROW_W+:NARROW_W]),
              .rd_out (ram_row_rdata[row*PAD_W+WIDE_COLS*WIDE_W+col*NARROW_W+:NARROW_W])
          );
        end
      end

      // Pad the read mux past the last macro row
      for (row = ROWS; row < (1 << ROW_W); row = row + 1) begin : g_pad_row
        assign ram_row_rdata[row*PAD_W+:PAD_W] = {PAD_W{1'b0}};
      end

`else

      // Behavioral model, read data undefined after a write
      reg [WIDTH-1:0] ram_store_q [0:DEPTH-1];
      reg [WIDTH-1:0] ram_rdata_q;

      always @(posedge clk) begin
        if (en_i) begin
          if (we_i) begin
            ram_store_q[addr_i] <= wdata_i;
            ram_rdata_q <= {WIDTH{1'bx}};
          end else begin
            ram_rdata_q <= ram_store_q[addr_i];
          end
        end
      end

      assign rdata_o = ram_rdata_q;

`endif
    end
  endgenerate

endmodule
