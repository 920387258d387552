// configuration signature: 32-bit multiple-input signature register

localparam integer EVR_SIG_W = 32;
localparam [EVR_SIG_W-1:0] EVR_SIG_POLY = 32'h04C1_1DB7;
localparam [EVR_SIG_W-1:0] EVR_SIG_SEED = 32'hFFFF_FFFF;

// sets: 0 is the global set, 1 + b is bank b
localparam integer EVR_SIG_SETS = 10;
localparam integer EVR_GLOBAL_WORDS = 44;
localparam integer EVR_DERIVED_WORDS = 5;

// one step with a word entering
function [EVR_SIG_W-1:0] sig_step;
  input [EVR_SIG_W-1:0] state;
  input [EVR_SIG_W-1:0] word;
  begin
    sig_step = {state[EVR_SIG_W-2:0], 1'b0} ^ (state[EVR_SIG_W-1] ? EVR_SIG_POLY : 0) ^ word;
  end
endfunction

// steps with no word entering, a constant count
function [EVR_SIG_W-1:0] sig_advance;
  input [EVR_SIG_W-1:0] state;
  input integer count;
  integer step;
  begin
    sig_advance = state;
    for (step = 0; step < count; step = step + 1) begin
      sig_advance = sig_step(sig_advance, {EVR_SIG_W{1'b0}});
    end
  end
endfunction
