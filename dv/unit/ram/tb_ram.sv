// RAM wrapper testbench

// Only rtl/ is counted, so the testbench carries no coverage points
/* verilator coverage_off */

// Random traffic on one 1R1W wrapper against a reference array
module tb_ram_1r1w_case #(
    parameter string NAME = "ram_1r1w",
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256,
    parameter int unsigned CYCLES = 40000
) (
    input  logic clk,
    input  logic start,
    output logic done,
    output int   errors
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  logic               write_en;
  logic  [ADDR_W-1:0] write_addr;
  logic  [ WIDTH-1:0] write_data;
  logic               read_en;
  logic  [ADDR_W-1:0] read_addr;
  logic  [ WIDTH-1:0] read_data;

  logic  [ WIDTH-1:0] reference       [DEPTH];
  bit                 written         [DEPTH];
  logic  [ WIDTH-1:0] expected;
  string              label;
  bit                 expected_known;
  int                 reads_checked;
  int                 same_address;
  int                 same_row;
  int                 back_to_back;
  bit                 last_read;
  logic  [ADDR_W-1:0] last_write_addr;

  cpn_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk(clk),
      .write_en(write_en),
      .write_addr(write_addr),
      .write_data(write_data),
      .read_en(read_en),
      .read_addr(read_addr),
      .read_data(read_data)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  function automatic logic [ADDR_W-1:0] random_addr();
    return ADDR_W'($urandom_range(DEPTH - 1));
  endfunction

  // Pick a read address near the write, to meet on one word or one row
  function automatic logic [ADDR_W-1:0] read_target(input logic [ADDR_W-1:0] write_at);
    int unsigned pick;
    int unsigned neighbour;
    pick = $urandom_range(99);
    if (pick < 25) return write_at;
    if (pick < 45) begin
      neighbour = 32'(write_at) ^ 1;
      return (neighbour < DEPTH) ? ADDR_W'(neighbour) : write_at;
    end
    if (pick < 55) return last_write_addr;
    return random_addr();
  endfunction

  // Update the reference at the edge, reads before writes
  always @(posedge clk) begin
    if (read_en) begin
      expected <= reference[read_addr];
      expected_known <= written[read_addr];
      if (write_en && read_addr == write_addr) same_address <= same_address + 1;
      else if (write_en && (read_addr >> 1) == (write_addr >> 1)) same_row <= same_row + 1;
      if (last_read) back_to_back <= back_to_back + 1;
    end
    last_read <= read_en;
    if (write_en) begin
      reference[write_addr] <= write_data;
      written[write_addr] <= 1'b1;
      last_write_addr <= write_addr;
    end
  end

  // Compare read data every cycle; it must hold between reads
  always @(negedge clk) begin
    if (expected_known && read_data !== expected) begin
      if (errors < 10) begin
        $display("%s: read data %h, expected %h", label, read_data, expected);
      end
      errors <= errors + 1;
    end
  end

  always @(posedge clk) begin
    if (read_en && written[read_addr]) reads_checked <= reads_checked + 1;
  end

  task automatic drive(input bit write, input logic [ADDR_W-1:0] waddr, input bit read,
                       input logic [ADDR_W-1:0] raddr);
    write_en <= write;
    write_addr <= waddr;
    write_data <= random_word();
    read_en <= read;
    read_addr <= raddr;
    @(negedge clk);
  endtask

  initial begin
    int unsigned write_percent;
    int unsigned read_percent;
    logic [ADDR_W-1:0] waddr;
    logic [ADDR_W-1:0] fifo_write;
    logic [ADDR_W-1:0] fifo_read;
    int unsigned lag;

    // Name the case, with the run's tag if given
    label = NAME;
    if ($value$plusargs("tag=%s", label)) label = {NAME, label};
    done = 1'b0;
    errors = 0;
    reads_checked = 0;
    same_address = 0;
    same_row = 0;
    back_to_back = 0;
    last_read = 1'b0;
    expected_known = 1'b0;
    last_write_addr = '0;
    write_en = 1'b0;
    read_en = 1'b0;
    write_addr = '0;
    read_addr = '0;
    write_data = '0;
    for (int index = 0; index < DEPTH; index++) written[index] = 1'b0;
    wait (start);
    @(negedge clk);

    // Fill the array as a FIFO with the read one word behind the write
    $display("%s: fill with reads one word behind", label);
    for (int index = 0; index <= DEPTH; index++) begin
      drive(index < DEPTH, ADDR_W'(index), index > 0, ADDR_W'(index - 1));
    end

    // Read every word back to back
    $display("%s: back-to-back sweep", label);
    for (int index = 0; index < DEPTH; index++) begin
      drive(1'b0, '0, 1'b1, ADDR_W'(index));
    end

    // Run random traffic in phases of changing density
    $display("%s: %0d random cycles", label, CYCLES);
    fifo_write = '0;
    fifo_read  = '0;
    for (int cycle = 0; cycle < CYCLES; cycle += 200) begin
      write_percent = $urandom_range(100);
      read_percent = $urandom_range(100);
      lag = $urandom_range(3);
      if ($urandom_range(3) == 0) begin
        // Move write and read pointers together, as a FIFO does
        for (int step = 0; step < 200; step++) begin
          drive(1'b1, fifo_write, 1'b1, fifo_read);
          fifo_write = (32'(fifo_write) == DEPTH - 1) ? '0 : fifo_write + 1'b1;
          if (step >= lag) fifo_read = (32'(fifo_read) == DEPTH - 1) ? '0 : fifo_read + 1'b1;
        end
      end else begin
        for (int step = 0; step < 200; step++) begin
          waddr = random_addr();
          drive($urandom_range(99) < write_percent, waddr, $urandom_range(99) < read_percent,
                read_target(waddr));
        end
      end
    end

    // Read everything once more
    $display("%s: final sweep", label);
    for (int index = 0; index < DEPTH; index++) begin
      drive(1'b0, '0, 1'b1, ADDR_W'(index));
    end
    drive(1'b0, '0, 1'b0, '0);
    drive(1'b0, '0, 1'b0, '0);

    if (same_address == 0 || same_row == 0 || back_to_back == 0) begin
      $display("%s: a case was not reached (same address %0d, same row %0d, back to back %0d)",
               label, same_address, same_row, back_to_back);
      errors = errors + 1;
    end
    if (errors == 0) begin
      $display("PASS %s (%0d reads checked, %0d same-address, %0d same-row, %0d back-to-back)",
               label, reads_checked, same_address, same_row, back_to_back);
    end else begin
      $display("FAIL %s (%0d mismatches)", label, errors);
    end
    done = 1'b1;
  end

endmodule

// Random traffic on one one-port wrapper against a reference array
module tb_ram_1p_case #(
    parameter string NAME = "ram_1p",
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 512,
    parameter int unsigned CYCLES = 40000
) (
    input  logic clk,
    input  logic start,
    output logic done,
    output int   errors
);

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic               en;
  logic               write_en;
  logic  [ADDR_W-1:0] addr;
  logic  [ WIDTH-1:0] write_data;
  logic  [ WIDTH-1:0] read_data;

  logic  [ WIDTH-1:0] reference        [DEPTH];
  bit                 written          [DEPTH];
  logic  [ WIDTH-1:0] expected;
  string              label;
  bit                 expected_known;
  int                 reads_checked;
  int                 write_after_read;
  int                 back_to_back;
  bit                 last_read;

  cpn_ram_1p #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk(clk),
      .en(en),
      .write_en(write_en),
      .addr(addr),
      .write_data(write_data),
      .read_data(read_data)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  // Update the reference at the edge
  always @(posedge clk) begin
    if (en && !write_en) begin
      expected <= reference[addr];
      expected_known <= written[addr];
      if (last_read) back_to_back <= back_to_back + 1;
      if (written[addr]) reads_checked <= reads_checked + 1;
    end
    if (en && write_en) begin
      reference[addr] <= write_data;
      written[addr]   <= 1'b1;
      if (last_read) write_after_read <= write_after_read + 1;
    end
    last_read <= en && !write_en;
  end

  // Compare read data every cycle; writes and idle cycles must not change it
  always @(negedge clk) begin
    if (expected_known && read_data !== expected) begin
      if (errors < 10) begin
        $display("%s: read data %h, expected %h", label, read_data, expected);
      end
      errors <= errors + 1;
    end
  end

  task automatic drive(input bit enable, input bit write, input logic [ADDR_W-1:0] address);
    en <= enable;
    write_en <= write;
    addr <= address;
    write_data <= random_word();
    @(negedge clk);
  endtask

  initial begin
    int unsigned busy_percent;
    int unsigned write_percent;
    logic [ADDR_W-1:0] previous;
    logic [ADDR_W-1:0] address;

    // Name the case, with the run's tag if given
    label = NAME;
    if ($value$plusargs("tag=%s", label)) label = {NAME, label};
    done = 1'b0;
    errors = 0;
    reads_checked = 0;
    write_after_read = 0;
    back_to_back = 0;
    last_read = 1'b0;
    expected_known = 1'b0;
    en = 1'b0;
    write_en = 1'b0;
    addr = '0;
    write_data = '0;
    for (int index = 0; index < DEPTH; index++) written[index] = 1'b0;
    wait (start);
    @(negedge clk);

    // Fill, then read every word back to back
    $display("%s: fill and back-to-back sweep", label);
    for (int index = 0; index < DEPTH; index++) drive(1'b1, 1'b1, ADDR_W'(index));
    for (int index = 0; index < DEPTH; index++) drive(1'b1, 1'b0, ADDR_W'(index));

    // Alternate reads with writes to the same and other words
    $display("%s: reads followed by writes", label);
    for (int index = 0; index < DEPTH; index++) begin
      drive(1'b1, 1'b0, ADDR_W'(index));
      drive(1'b1, 1'b1, ADDR_W'(index));
      drive(1'b1, 1'b1, ADDR_W'($urandom_range(DEPTH - 1)));
      drive(1'b0, 1'b1, ADDR_W'(index));
    end

    // Run random traffic in phases of changing density
    $display("%s: %0d random cycles", label, CYCLES);
    previous = '0;
    for (int cycle = 0; cycle < CYCLES; cycle += 200) begin
      busy_percent  = $urandom_range(100);
      write_percent = $urandom_range(100);
      for (int step = 0; step < 200; step++) begin
        address = ($urandom_range(3) == 0) ? previous : ADDR_W'($urandom_range(DEPTH - 1));
        drive($urandom_range(99) < busy_percent, $urandom_range(99) < write_percent, address);
        previous = address;
      end
    end

    // Read everything once more
    $display("%s: final sweep", label);
    for (int index = 0; index < DEPTH; index++) drive(1'b1, 1'b0, ADDR_W'(index));
    drive(1'b0, 1'b0, '0);
    drive(1'b0, 1'b0, '0);

    if (write_after_read == 0 || back_to_back == 0) begin
      $display("%s: a case was not reached (write after read %0d, back to back %0d)", label,
               write_after_read, back_to_back);
      errors = errors + 1;
    end
    if (errors == 0) begin
      $display("PASS %s (%0d reads checked, %0d writes right after a read, %0d back-to-back)",
               label, reads_checked, write_after_read, back_to_back);
    end else begin
      $display("FAIL %s (%0d mismatches)", label, errors);
    end
    done = 1'b1;
  end

endmodule

module tb_ram;

  localparam int unsigned CASES = 10;

  logic clk;
  logic start;
  logic [CASES-1:0] done;
  int errors[CASES];
  int unsigned seed;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Sizes used by the design, then shapes that cover the other tilings
  tb_ram_1r1w_case #(
      .NAME ("ram_1r1w_2048x32"),
      .WIDTH(32),
      .DEPTH(2048)
  ) u_packet_buffer (
      .clk(clk),
      .start(start),
      .done(done[0]),
      .errors(errors[0])
  );

  tb_ram_1r1w_case #(
      .NAME ("ram_1r1w_256x32"),
      .WIDTH(32),
      .DEPTH(256)
  ) u_delay_buffer (
      .clk(clk),
      .start(start),
      .done(done[1]),
      .errors(errors[1])
  );

  tb_ram_1r1w_case #(
      .NAME ("ram_1r1w_256x33"),
      .WIDTH(33),
      .DEPTH(256)
  ) u_mailbox_out (
      .clk(clk),
      .start(start),
      .done(done[2]),
      .errors(errors[2])
  );

  tb_ram_1p_case #(
      .NAME ("ram_1p_512x64"),
      .WIDTH(64),
      .DEPTH(512)
  ) u_image_512 (
      .clk(clk),
      .start(start),
      .done(done[3]),
      .errors(errors[3])
  );

  tb_ram_1p_case #(
      .NAME ("ram_1p_8x64"),
      .WIDTH(64),
      .DEPTH(8)
  ) u_image_8 (
      .clk(clk),
      .start(start),
      .done(done[4]),
      .errors(errors[4])
  );

  tb_ram_1p_case #(
      .NAME ("ram_1p_4x64"),
      .WIDTH(64),
      .DEPTH(4)
  ) u_image_4 (
      .clk(clk),
      .start(start),
      .done(done[5]),
      .errors(errors[5])
  );

  tb_ram_1r1w_case #(
      .NAME ("ram_1r1w_300x100"),
      .WIDTH(100),
      .DEPTH(300)
  ) u_wide_odd (
      .clk(clk),
      .start(start),
      .done(done[6]),
      .errors(errors[6])
  );

  tb_ram_1r1w_case #(
      .NAME ("ram_1r1w_1000x12"),
      .WIDTH(12),
      .DEPTH(1000)
  ) u_narrow_odd (
      .clk(clk),
      .start(start),
      .done(done[7]),
      .errors(errors[7])
  );

  tb_ram_1p_case #(
      .NAME ("ram_1p_300x64"),
      .WIDTH(64),
      .DEPTH(300)
  ) u_image_300 (
      .clk(clk),
      .start(start),
      .done(done[8]),
      .errors(errors[8])
  );

  tb_ram_1p_case #(
      .NAME ("ram_1p_100x100"),
      .WIDTH(100),
      .DEPTH(100)
  ) u_wide_1p (
      .clk(clk),
      .start(start),
      .done(done[9]),
      .errors(errors[9])
  );

  initial begin
    int total;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_ram: seed %0d, %0d wrappers", seed, CASES);
    start = 1'b0;
    repeat (4) @(posedge clk);
    start = 1'b1;
    wait (&done);
    total = 0;
    for (int index = 0; index < CASES; index++) total += errors[index];
    $display("tb_ram: %0d mismatches in all", total);
    if (total != 0) $error("tb_ram: %0d mismatches", total);
    $finish;
  end

  initial begin
    #50ms;
    $display("FAIL tb_ram_timeout");
    $finish;
  end

endmodule
