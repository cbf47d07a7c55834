// Channel commands, run states and command status

// RUN STATES
localparam integer RUN_STATE_BITS = 3;
localparam [2:0] RUN_DISABLED = 3'd0;
localparam [2:0] RUN_PARKING = 3'd1;
localparam [2:0] RUN_PARKED = 3'd2;
localparam [2:0] RUN_INITIALIZING = 3'd3;
localparam [2:0] RUN_SLEWING = 3'd4;
localparam [2:0] RUN_READY = 3'd5;
localparam [2:0] RUN_ACTIVE = 3'd6;

// OPCODES
localparam integer CMD_OP_BITS = 4;
localparam [3:0] CMD_WRITE = 4'd0;
localparam [3:0] CMD_ENABLE = 4'd1;
localparam [3:0] CMD_DISABLE = 4'd2;
localparam [3:0] CMD_PARK = 4'd3;
localparam [3:0] CMD_INIT = 4'd4;
localparam [3:0] CMD_SLEW = 4'd5;
localparam [3:0] CMD_START = 4'd6;
localparam [3:0] CMD_NCO = 4'd7;
localparam [3:0] CMD_CL_PHASE = 4'd8;
localparam [3:0] CMD_READ = 4'd9;
localparam [3:0] CMD_OVERLAY = 4'd10;

// STATUS CODES
localparam integer CMD_STATUS_BITS = 3;
localparam [2:0] CMD_OK = 3'd0;
localparam [2:0] CMD_BAD_STATE = 3'd1;
localparam [2:0] CMD_BAD_VALUE = 3'd2;
localparam [2:0] CMD_BUSY = 3'd3;
localparam [2:0] CMD_STALE = 3'd4;
localparam [2:0] CMD_UNSUPPORTED = 3'd5;

// COMMAND WORD
localparam integer CMD_ARG0_LSB = 0;  // 32 bits
localparam integer CMD_ARG1_LSB = 32;  // 32 bits
localparam integer CMD_ARG2_LSB = 64;  // 32 bits
localparam integer CMD_ARGUMENT_BITS = 96;  // arguments 0 to 2
// The data written to a channel register travels in argument 2. Only INIT takes
// argument 2 from CMD_ARG2.
localparam integer CMD_DATA_LSB = 64;
localparam integer CMD_LANE_LSB = 96;  // 6 bits, context lane for WRITE and READ
localparam integer CMD_LANE_BITS = 6;
localparam integer CMD_CHANNEL_LSB = 102;  // 5 bits
localparam integer CMD_OP_LSB = 107;  // 4 bits
localparam integer CMD_GENERATION_LSB = 111;  // 4 bits
localparam integer CMD_SOURCE_BIT = 115;  // 0 host, 1 loop processor
localparam integer CMD_BITS = 116;

// QUEUE
localparam integer CMD_QUEUE_HOST = 4;
localparam integer CMD_QUEUE_LOOP = 2;  // reserved for the loop processor

// RESULT WORD, RETURNED FOR EVERY COMMAND
localparam integer RESULT_DATA_LSB = 0;  // 32 bits, READ data
localparam integer RESULT_STATUS_LSB = 32;  // 3 bits
localparam integer RESULT_OP_LSB = 35;  // 4 bits
localparam integer RESULT_CHANNEL_LSB = 39;  // 5 bits
localparam integer RESULT_SOURCE_BIT = 44;
localparam integer RESULT_BITS = 45;

// CL PHASE REQUEST, DATA FIELDS
localparam integer CL_PHASE_LSB = 0;  // 7 bits, phase j of 0 to 74
localparam integer CL_PHASE_BITS = 7;
localparam integer CL_FIELD_BITS = 16;  // bits 15:7 must be zero
localparam integer CL_EPOCH_LSB = 16;  // 16 bits, epoch count of the install
localparam integer CL_PHASE_LAST = 74;
localparam integer CL_PHASE_CHIPS = 20460;  // composite chips of one CM period
localparam integer CL_CHIPS_BITS = 21;
// INIT with this bit of slew_count set resets the generator and takes the
// count in the low bits instead of the five fill chips.
localparam integer CL_SLEW_FLAG_BIT = 23;

// OVERLAY PHASE REQUEST, DATA FIELDS
localparam integer OVL_BIT_LSB = 0;  // 11 bits, overlay bit index k
localparam integer OVL_FIELD_BITS = 16;  // bits 15:11 must be zero
localparam integer OVL_EPOCH_LSB = 16;  // 16 bits, epoch count of the install

// NCO COMMAND, CODE MOVE IN THE PEND_BLOCK LANE
localparam integer NCO_MOVE_LSB = 16;  // 2 bits
localparam [1:0] MOVE_NONE = 2'b00;
localparam [1:0] MOVE_AHEAD = 2'b01;  // code rate + 2^22 for one block
localparam [1:0] MOVE_BACK = 2'b11;  // code rate - 2^22 for one block
localparam integer MOVE_RATE_SHIFT = 22;

// CL ENTRY STATES, CH_STATUS BITS 18:16
localparam integer CL_STATE_BITS = 3;
localparam integer CL_STATUS_LSB = 16;
localparam [2:0] CL_NONE = 3'd0;
localparam [2:0] CL_COMPUTING = 3'd1;
localparam [2:0] CL_WAITING = 3'd2;
localparam [2:0] CL_INSTALLED = 3'd3;
localparam [2:0] CL_LATE = 3'd4;
localparam [2:0] CL_DISCARDED = 3'd5;
