// Victim and one-holder relations on the tracker CAM

module trk_lines #(
    parameter integer NUM_SLICES = 2,
    parameter integer SETS = 8
) (
    hold_i,
    req_valid_i,
    req_line_i,
    vic_valid_i,
    vic_line_i,
    start_vic_i,
    start_line_i,
    start_vic_line_i,
    vic_clash_o,
    two_hold_o
);

  `include "apl_cfg.vh"

  localparam integer SLICE_W = $clog2(NUM_SLICES);
  localparam integer SET_W = $clog2(SETS);

  // Holding trackers and CAM entries, of both classes. Only request trackers hold victims.
  input wire [NUM_TRK_ALL-1:0] hold_i;
  input wire [NUM_TRK_ALL-1:0] req_valid_i;
  input wire [NUM_TRK_ALL*LINE_W-1:0] req_line_i;
  input wire [NUM_TRK-1:0] vic_valid_i;
  input wire [NUM_TRK*LINE_W-1:0] vic_line_i;

  // Active start with a valid victim
  input wire start_vic_i;
  input wire [LINE_W-1:0] start_line_i;
  input wire [LINE_W-1:0] start_vic_line_i;

  output reg vic_clash_o;
  output reg two_hold_o;

  // Check the victim against its request and the CAM
  integer other;
  always @* begin
    vic_clash_o = 1'b0;
    if (start_vic_i) begin
      if (start_vic_line_i[SLICE_W+:SET_W] != start_line_i[SLICE_W+:SET_W]) vic_clash_o = 1'b1;
      if (start_vic_line_i == start_line_i) vic_clash_o = 1'b1;
      for (other = 0; other < NUM_TRK_ALL; other = other + 1) begin
        // A holding tracker's line is not resident or sits in a busy way
        if (hold_i[other] && req_valid_i[other] &&
            req_line_i[other*LINE_W+:LINE_W] == start_vic_line_i) begin
          vic_clash_o = 1'b1;
        end
        // A victim's way was written with the new line, so it is not resident any more
        if (other < NUM_TRK && vic_valid_i[other] && vic_line_i[other*LINE_W+:LINE_W] == start_vic_line_i) begin
          vic_clash_o = 1'b1;
        end
      end
    end
  end

  // Find two holders of one line
  integer first;
  integer second;
  always @* begin
    two_hold_o = 1'b0;
    for (first = 0; first < NUM_TRK_ALL; first = first + 1) begin
      for (second = 0; second < NUM_TRK_ALL; second = second + 1) begin
        if (first != second && hold_i[first] && req_valid_i[first]) begin
          if (hold_i[second] && req_valid_i[second] &&
              req_line_i[first*LINE_W+:LINE_W] == req_line_i[second*LINE_W+:LINE_W]) begin
            two_hold_o = 1'b1;
          end
          if (second < NUM_TRK && vic_valid_i[second] &&
              req_line_i[first*LINE_W+:LINE_W] == vic_line_i[second*LINE_W+:LINE_W]) begin
            two_hold_o = 1'b1;
          end
        end
      end
    end
  end

endmodule
