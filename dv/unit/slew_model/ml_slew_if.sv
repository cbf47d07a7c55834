interface ml_slew_if (
    input logic clk,
    input logic rst_n
);
  logic                                                         slew_load_valid;
  logic [                                                  3:0] slew_load_index;
  logic [                                                127:0] slew_load_data;
  logic                                                         slew_start;
  logic                                                         slew_init;
  logic [                                                  4:0] slew_channel;
  logic [                                                 23:0] slew_count;
  logic [                                                 95:0] slew_args;
  logic                                                         slew_busy;
  logic                                                         slew_done;
  logic                                                         slew_store_request;
  logic [                                                  3:0] slew_store_index;
  logic [                                                127:0] slew_store_data;
  logic [ml_model_pkg::ML_PROFILES*ml_model_pkg::PBUS_BITS-1:0] profile_bus;
endinterface
