// Scheduler states and timing

// SEQUENCER STATES
localparam integer SEQ_STATE_BITS = 4;
localparam [3:0] SEQ_IDLE = 4'd0;
localparam [3:0] SEQ_ACTIVATE = 4'd1;  // ready channels are activated
localparam [3:0] SEQ_PASS = 4'd2;  // sched_pass_start, first selection
localparam [3:0] SEQ_LOAD = 4'd3;
localparam [3:0] SEQ_STREAM = 4'd4;
localparam [3:0] SEQ_DRAIN = 4'd5;
localparam [3:0] SEQ_STORE = 4'd6;
localparam [3:0] SEQ_LAST = 4'd7;  // last store write, next selection
localparam [3:0] SEQ_HOLD = 4'd8;  // sched_hold stretches the pass between slots

// SLOT TIMING
localparam integer SEQ_COUNT_BITS = 10;
localparam integer SEQ_LOAD_CYCLES = 22;  // eleven reads, the read latency and the Weil start
localparam integer SEQ_BUFFER_FIRST_READ = 20;  // load cycle that reads sample word 0
localparam integer SEQ_STORE_WORDS = 7;
localparam integer SEQ_WINDOW_LAST = 500;  // last stream cycle a command may start in

// COMMAND PROCESSOR STATES
localparam integer CMDP_STATE_BITS = 3;
localparam [2:0] CMDP_IDLE = 3'd0;
localparam [2:0] CMDP_CHECK = 3'd1;
localparam [2:0] CMDP_WAIT = 3'd2;  // context read in flight
localparam [2:0] CMDP_FINISH = 3'd3;  // merge and write, or return READ data
localparam [2:0] CMDP_SLEW_LOAD = 3'd4;
localparam [2:0] CMDP_SLEW_WAIT = 3'd5;

// SLEW CONTROL STATES
localparam integer SLEWC_STATE_BITS = 2;
localparam [1:0] SLEWC_IDLE = 2'd0;
localparam [1:0] SLEWC_LOAD = 2'd1;  // the command processor loads the slew engine
localparam [1:0] SLEWC_RUN = 2'd2;
localparam [1:0] SLEWC_STORE = 2'd3;
