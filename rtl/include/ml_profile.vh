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
localparam integer PROF_WEIL = 11;
localparam integer PROF_TMBOC = 12;  // slot mask bits 31:0
localparam integer PROF_OVERLAY = 13;
localparam integer PROF_USED_REGS = 14;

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

// WEIL REGISTER
localparam integer PWEIL_ARMS_LSB = 0;  // 2 bits: bit 0 data arm, bit 1 pilot arm in Weil mode
localparam integer PWEIL_MOD0_LSB = 2;  // 2 bits, data arm modulation
localparam integer PWEIL_MOD1_LSB = 4;  // 2 bits, pilot arm modulation
localparam integer PWEIL_OVERLAY_LSB = 6;  // 2 bits, overlay LFSRs XORed into the pilot
localparam integer PWEIL_PAD_LSB = 8;  // 7 bits, pad chip j in bit 8 + j
localparam integer PWEIL_LENGTH_LSB = 16;  // 14 bits, Weil length N
localparam integer MODULATION_BITS = 2;
localparam [1:0] MOD_BPSK = 2'd0;
localparam [1:0] MOD_BOC11 = 2'd1;
localparam [1:0] MOD_TMBOC = 2'd2;  // 3 is reserved and acts as BPSK

// OVERLAY REGISTER
localparam integer POVL_TMBOC_TOP_BIT = 0;  // slot mask bit 32
localparam integer POVL_LENGTH_LSB = 16;  // 11 bits, 0 = no cut

// WEIL CODE SIZES
localparam integer WEIL_LENGTH_BITS = 14;
localparam integer WEIL_INDEX_BITS = 13;  // w
localparam integer WEIL_INSERT_BITS = 14;  // p
localparam integer WEIL_PAD_CHIPS = 7;
localparam integer WEIL_EXTENSION = 64;  // table bits past N that repeat bits 0 to 63
localparam integer TMBOC_SLOTS = 33;
localparam integer TMBOC_SLOT_BITS = 6;
localparam integer OVERLAY_BITS = 11;  // overlay LFSR stages
localparam integer OVERLAY_COUNT_BITS = 11;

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
localparam integer PBUS_WEIL_ARMS_LSB = 216;  // 2
localparam integer PBUS_MOD0_LSB = 218;  // 2
localparam integer PBUS_MOD1_LSB = 220;  // 2
localparam integer PBUS_OVERLAY_LSB = 222;  // 2
localparam integer PBUS_PAD_LSB = 224;  // 7
localparam integer PBUS_WEIL_LENGTH_LSB = 231;  // 14
localparam integer PBUS_TMBOC_LSB = 245;  // 33
localparam integer PBUS_OVERLAY_LENGTH_LSB = 278;  // 11
localparam integer PBUS_BITS = 289;
