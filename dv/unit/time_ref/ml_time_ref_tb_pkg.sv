package ml_time_ref_tb_pkg;

  `include "ml_record.vh"
  `include "ml_time.vh"
  `include "ml_time_ref.svh"

  typedef struct {
    int due;
    bit write;
    bit [7:0] offset;
    bit [31:0] data;
  } register_access_t;

  typedef struct {
    int due;
    int channel;
  } capture_slot_t;

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic int pick(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

endpackage
