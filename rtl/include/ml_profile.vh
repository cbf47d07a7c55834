// Code profile fields

localparam integer PROFILE_REGS = 16;  // registers a profile, 64 bytes
localparam integer PROF_TAPS0 = 0;
localparam integer PROF_TAPS1 = 1;
localparam integer PROF_TAPS2 = 2;
localparam integer PROF_SHORT0 = 3;  // 20 bits, 0 = no short cycle
localparam integer PROF_SHORT1 = 4;  // 14 bits
localparam integer PROF_SHORT2 = 5;  // 13 bits
localparam integer PROF_CLOCK = 6;
localparam integer PROF_ARM = 7;
localparam integer PROF_PERIOD = 8;
localparam integer PROF_SEC0 = 9;
localparam integer PROF_SEC1 = 10;
localparam integer PROF_USED_REGS = 11;

// CLOCK REGISTER
localparam integer PCLK_SLOTS0_LSB = 0;  // 2 bits: bit 0 even chips, bit 1 odd chips
localparam integer PCLK_SLOTS1_LSB = 2;
localparam integer PCLK_SLOTS2_LSB = 4;
localparam integer PCLK_RESTART_LSB = 8;  // 3 bits, restart LFSR k at each millisecond
localparam integer PROF_SLOT_BITS = 2;  // clock or arm slots of one LFSR

// ARM REGISTER
localparam integer PARM_SELECT0_LSB = 0;  // 3 bits, LFSRs summed into the data arm
localparam integer PARM_SLOTS0_LSB = 3;  // 2 bits
localparam integer PARM_SELECT1_LSB = 8;  // pilot arm
localparam integer PARM_SLOTS1_LSB = 11;

// PERIOD REGISTER
localparam integer PPER_MS_CHIPS_LSB = 0;  // 14 bits, composite chips a millisecond
localparam integer PPER_PERIOD_MS_LSB = 16;  // 5 bits, code period in milliseconds

// SECONDARY CODE REGISTERS
localparam integer PSEC_CODE_LSB = 0;  // 20 bits, bit 0 first
localparam integer PSEC_LENGTH_LSB = 24;  // 5 bits, 0 = none

// PACKED PROFILE BUS, ONE PROFILE
localparam integer PBUS_TAPS0_LSB = 0;
localparam integer PBUS_TAPS1_LSB = 27;
localparam integer PBUS_TAPS2_LSB = 54;
localparam integer PBUS_SHORT0_LSB = 81;  // 20
localparam integer PBUS_SHORT1_LSB = 101;  // 14
localparam integer PBUS_SHORT2_LSB = 115;  // 13
localparam integer PBUS_CLOCK_LSB = 128;  // 9: slots 2+2+2, restart 3
localparam integer PBUS_ARM_LSB = 137;  // 10: select0 3, slots0 2, select1 3, slots1 2
localparam integer PBUS_ARM_SLOTS0_LSB = 140;  // data arm slots within the packed arm field
localparam integer PBUS_ARM_SLOTS1_LSB = 145;  // pilot arm slots
localparam integer PBUS_MS_CHIPS_LSB = 147;  // 14
localparam integer PBUS_PERIOD_MS_LSB = 161;  // 5
localparam integer PBUS_SEC0_LSB = 166;  // 20
localparam integer PBUS_SEC0_LENGTH_LSB = 186;  // 5
localparam integer PBUS_SEC1_LSB = 191;  // 20
localparam integer PBUS_SEC1_LENGTH_LSB = 211;  // 5
localparam integer PBUS_BITS = 216;
