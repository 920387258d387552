// run-state sequencer encoding
localparam integer EVR_RUN_W = 3;
localparam [EVR_RUN_W-1:0] EVR_RUN_OFF = 3'd0;
localparam [EVR_RUN_W-1:0] EVR_RUN_SOFT_START = 3'd1;
localparam [EVR_RUN_W-1:0] EVR_RUN_REGULATE = 3'd2;
localparam [EVR_RUN_W-1:0] EVR_RUN_SOFT_STOP = 3'd3;
localparam [EVR_RUN_W-1:0] EVR_RUN_HICCUP = 3'd4;
localparam [EVR_RUN_W-1:0] EVR_RUN_FAULT = 3'd5;

// reference ramp mode from the sequencer
localparam integer EVR_RAMP_W = 2;
localparam [EVR_RAMP_W-1:0] EVR_RAMP_ZERO = 2'd0;
localparam [EVR_RAMP_W-1:0] EVR_RAMP_START = 2'd1;
localparam [EVR_RAMP_W-1:0] EVR_RAMP_TRACK = 2'd2;
localparam [EVR_RAMP_W-1:0] EVR_RAMP_STOP = 2'd3;
