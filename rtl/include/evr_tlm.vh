// telemetry widths

// power product: Vout code times a non-negative total current
localparam integer EVR_POWER_W = EVR_VOUT_W + EVR_ITOT_W - 1;

// block averages over 2^k updates, k up to 15
localparam integer EVR_WINDOW_W = 4;
localparam integer EVR_WINDOW_MAX = 15;
localparam integer EVR_WINDOW_COUNT_W = EVR_WINDOW_MAX + 1;

// energy: fractional pre-accumulator and the register its carry steps
localparam integer EVR_PREACC_W = 24;
localparam integer EVR_ENERGY_W = 48;

// fault log and counters
localparam integer EVR_TIME_W = 32;
localparam integer EVR_COUNTER_W = 32;
localparam integer EVR_LOG_SLOT_W = 4;
localparam integer EVR_LOG_COUNT_W = EVR_LOG_SLOT_W + 1;
localparam integer EVR_LOG_CAUSE_LSB = 0;
localparam integer EVR_LOG_PHASE_LSB = 16;
localparam integer EVR_LOG_PHASE_MAX = 8;
