// Record intake of one source, held in a 1R1W array until the manager takes it.
module ml_host_intake #(
    parameter integer RECORDS = 16
) (
    clk,
    rst_n,
    intake_valid,
    intake_beat,
    intake_data,
    intake_keep,
    intake_drop,
    intake_ready,
    intake_available,
    intake_settled,
    intake_admit,
    intake_discard,
    intake_read,
    intake_read_beat,
    intake_read_last,
    intake_read_data
);

  `include "ml_sizes.vh"

  input wire clk;
  input wire rst_n;

  input wire intake_valid;
  input wire [ML_RECORD_BEAT_BITS-1:0] intake_beat;
  input wire [ML_BEAT_BITS-1:0] intake_data;
  input wire intake_keep;

  output reg intake_drop;
  output wire intake_ready;

  output wire intake_available;
  output wire intake_settled;
  input wire intake_admit;
  input wire intake_discard;

  input wire intake_read;
  input wire [ML_RECORD_BEAT_BITS-1:0] intake_read_beat;
  input wire intake_read_last;
  output wire [ML_BEAT_BITS-1:0] intake_read_data;

  localparam integer RECORD_BITS = $clog2(RECORDS);
  localparam integer POINTER_BITS = RECORD_BITS + 1;
  localparam integer DEPTH = RECORDS * ML_RECORD_BEATS;
  localparam integer ADDRESS_BITS = RECORD_BITS + 2;
  localparam integer HALF_BITS = ML_BEAT_BITS / 2;

  // POINTERS
  // Records are written at intake_write, decided at intake_decide and
  // released at intake_free, in that order.
  reg  [POINTER_BITS-1:0] intake_write;
  reg  [POINTER_BITS-1:0] intake_decide;
  reg  [POINTER_BITS-1:0] intake_free;
  reg                     intake_accept;

  wire [POINTER_BITS-1:0] intake_count;
  wire                    intake_full;
  wire                    intake_first;
  wire                    intake_store;

  assign intake_count = intake_write - intake_free;
  assign intake_full = intake_count == RECORDS[POINTER_BITS-1:0];
  assign intake_first = intake_valid && intake_beat == 2'd0;
  assign intake_ready = !intake_full;
  assign intake_store = intake_valid &&
      (intake_first ? intake_keep && !intake_full : intake_accept);

  // WRITE SIDE
  // The decision for a record is taken on its first beat and held for the
  // other three, because the source cannot wait.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_accept <= 1'b0;
      intake_drop   <= 1'b0;
      intake_write  <= {POINTER_BITS{1'b0}};
    end else begin
      intake_drop <= intake_first && intake_keep && intake_full;
      if (intake_first) begin
        intake_accept <= intake_keep && !intake_full;
      end
      if (intake_store && intake_beat == 2'd3) begin
        intake_write <= intake_write + 1'b1;
      end
    end
  end

  // MANAGER SIDE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_decide <= {POINTER_BITS{1'b0}};
      intake_free   <= {POINTER_BITS{1'b0}};
    end else begin
      if (intake_admit || intake_discard) begin
        intake_decide <= intake_decide + 1'b1;
      end
      if (intake_discard || (intake_read && intake_read_last)) begin
        intake_free <= intake_free + 1'b1;
      end
    end
  end

  assign intake_available = intake_write != intake_decide;
  assign intake_settled   = intake_decide == intake_free;

  // STORAGE
  // Each beat is split over two 64-bit arrays to match the register file.
  wire [ADDRESS_BITS-1:0] write_address;
  wire [ADDRESS_BITS-1:0] read_address;

  assign write_address = {intake_write[RECORD_BITS-1:0], intake_beat};
  assign read_address  = {intake_free[RECORD_BITS-1:0], intake_read_beat};

  ml_ram_1r1w #(
      .WIDTH(HALF_BITS),
      .DEPTH(DEPTH)
  ) u_ram_low (
      .clk              (clk),
      .ram_write_enable (intake_store),
      .ram_write_address(write_address),
      .ram_write_data   (intake_data[HALF_BITS-1:0]),
      .ram_read_enable  (intake_read),
      .ram_read_address (read_address),
      .ram_read_data    (intake_read_data[HALF_BITS-1:0])
  );

  ml_ram_1r1w #(
      .WIDTH(HALF_BITS),
      .DEPTH(DEPTH)
  ) u_ram_high (
      .clk              (clk),
      .ram_write_enable (intake_store),
      .ram_write_address(write_address),
      .ram_write_data   (intake_data[ML_BEAT_BITS-1:HALF_BITS]),
      .ram_read_enable  (intake_read),
      .ram_read_address (read_address),
      .ram_read_data    (intake_read_data[ML_BEAT_BITS-1:HALF_BITS])
  );

endmodule
