// Tracker one-hot decode

// Needs NUM_TRK, NUM_TRK_ALL and TRK_W from apl_cfg.vh
function automatic [NUM_TRK-1:0] trk_one_hot;
  input enable;
  input [TRK_W-1:0] index;
  begin
    trk_one_hot = enable ? ({{(NUM_TRK - 1) {1'b0}}, 1'b1} << index) : {NUM_TRK{1'b0}};
  end
endfunction

// Eviction trackers follow the request trackers
function automatic [NUM_TRK_ALL-1:0] trk_all_one_hot;
  input enable;
  input [TRK_W-1:0] index;
  begin
    trk_all_one_hot = enable ? ({{(NUM_TRK_ALL - 1) {1'b0}}, 1'b1} << index) : {NUM_TRK_ALL{1'b0}};
  end
endfunction
