class ml_ring_reader;
  ml_firmware           firmware;
  ml_axi_memory         memory;
  int                   ring;
  bit           [ 31:0] base;
  int unsigned          size;
  int unsigned          read_index       = 0;
  int unsigned          write_index      = 0;
  bit                   paused           = 0;
  bit                   running          = 0;
  int unsigned          poll_cycles      = 400;
  bit           [511:0] records     [$];
  int unsigned          records_read     = 0;

  function new(ml_firmware firmware, ml_axi_memory memory, int ring);
    this.firmware = firmware;
    this.memory = memory;
    this.ring = ring;
  endfunction

  task configure(bit [31:0] base, int unsigned size, int unsigned mark);
    this.base   = base;
    this.size   = size;
    read_index  = 0;
    write_index = 0;
    firmware.write(ring_address(ring, RING_CTRL_OFFSET), 0);
    firmware.write(ring_address(ring, RING_ADDR_OFFSET), base);
    firmware.write(ring_address(ring, RING_SIZE_OFFSET), size);
    firmware.write(ring_address(ring, RING_MARK_OFFSET), mark);
    firmware.write(ring_address(ring, RING_READ_OFFSET), 0);
    firmware.write(ring_address(ring, RING_CTRL_OFFSET), 1);
    firmware.expect_read(ring_address(ring, RING_WRITE_OFFSET), 0, "R_WRITE after enable");
  endtask

  // Records between R_READ and R_WRITE are committed, so the memory model guards them.
  task poll();
    bit [31:0] value;
    firmware.read(ring_address(ring, RING_WRITE_OFFSET), value);
    check(value < size, $sformatf("ring %0d R_WRITE %0d beyond size %0d", ring, value, size));
    if (value >= size) return;
    write_index = value;
    for (int unsigned index = read_index; index != write_index; index = (index + 1) % size)
      memory.protect[base+32'(64*index)] = 1;
    if (paused || read_index == write_index) return;

    while (read_index != write_index) begin
      bit [31:0] address = base + 32'(64 * read_index);
      records.push_back(memory.read_record(address));
      memory.protect.delete(address);
      records_read++;
      read_index = (read_index + 1) % size;
    end
    firmware.write(ring_address(ring, RING_READ_OFFSET), read_index);
  endtask

  task run();
    running = 1;
    while (running) begin
      poll();
      firmware.wait_cycles(poll_cycles);
    end
  endtask

  function int unsigned level();
    return (write_index + size - read_index) % size;
  endfunction
endclass
