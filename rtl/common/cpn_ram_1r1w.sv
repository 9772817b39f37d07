// RAM wrapper, one read and one write port

module cpn_ram_1r1w #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WRITE_COPIES = 1
) (
    input  logic                                        clk,
    input  logic                                        write_en,
    // Equal copies of the write address, each driving its share of the banks
    input  logic [ WRITE_COPIES-1:0][$clog2(DEPTH)-1:0] write_addr,
    input  logic [        WIDTH-1:0]                    write_data,
    input  logic                                        read_en,
    input  logic [$clog2(DEPTH)-1:0]                    read_addr,
    output logic [        WIDTH-1:0]                    read_data
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam bit USE_FLOPS = WIDTH * DEPTH <= FLOP_MAX_BITS;

  // Register file macro geometry
  localparam int unsigned MACRO_ROWS = 128;
  localparam int unsigned MACRO_ROW_ADDR_W = 7;
  localparam int unsigned MACRO_ROW_W = 64;

  // Words that share one macro row through the write mask
  function automatic int unsigned words_per_row(int unsigned word_width);
    int unsigned words = 1;
    while (2 * words * word_width <= MACRO_ROW_W) words = 2 * words;
    return words;
  endfunction

  localparam int unsigned SLOTS = words_per_row(WIDTH);
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned LANES = (SLOTS * WIDTH + MACRO_ROW_W - 1) / MACRO_ROW_W;
  localparam int unsigned BANK_DATA_W = LANES * MACRO_ROW_W;
  localparam int unsigned BANK_WORDS = MACRO_ROWS * SLOTS;
  localparam int unsigned BANKS = (DEPTH + BANK_WORDS - 1) / BANK_WORDS;
  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned WAYS = BANKS * SLOTS;
  localparam int unsigned SPLIT_ADDR_W = SLOT_W + MACRO_ROW_ADDR_W + BANK_W;

  if (USE_FLOPS) begin : g_flops

    // Read data appears the cycle after read_en. A read of the address being
    // written in the same cycle returns the old contents.
    logic [WIDTH-1:0] storage[DEPTH];

    always_ff @(posedge clk) begin
      if (write_en) storage[write_addr[0]] <= write_data;
    end

    always_ff @(posedge clk) begin
      if (read_en) read_data <= storage[read_addr];
    end

  end else begin : g_macros

    logic [SPLIT_ADDR_W-1:0] read_split;
    logic [MACRO_ROW_ADDR_W-1:0] read_row;
    logic [BANK_W-1:0] read_bank;
    logic [BANK_DATA_W-1:0] row_data;
    logic [BANK_DATA_W-1:0] bank_read_data[BANKS];
    logic [WIDTH-1:0] way_words[WAYS];

    // Split the read address into bank, row and slot
    assign read_split = SPLIT_ADDR_W'(read_addr);
    assign read_row   = read_split[SLOT_W+:MACRO_ROW_ADDR_W];
    assign read_bank  = read_split[SLOT_W+MACRO_ROW_ADDR_W+:BANK_W];

    // Copy the word into every slot
    always_comb begin
      row_data = '0;
      for (int slot = 0; slot < SLOTS; slot++) row_data[slot*WIDTH+:WIDTH] = write_data;
    end

    // Tile the macros in depth (banks) and width (lanes). Each bank takes
    // its write address from its own copy, so that no one register drives
    // the write masks of every macro.
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      localparam int unsigned COPY = bank % WRITE_COPIES;

      logic [SPLIT_ADDR_W-1:0] write_split;
      logic [MACRO_ROW_ADDR_W-1:0] write_row;
      logic [BANK_DATA_W-1:0] row_mask;
      logic bank_write;
      logic bank_read;

      // Split the write address into bank, row and slot
      assign write_split = SPLIT_ADDR_W'(write_addr[COPY]);
      assign write_row   = write_split[SLOT_W+:MACRO_ROW_ADDR_W];

      // Mask all slots but the one written
      if (SLOTS > 1) begin : g_slot_mask
        always_comb begin
          row_mask = '0;
          for (int slot = 0; slot < SLOTS; slot++) begin
            row_mask[slot*WIDTH+:WIDTH] = {WIDTH{write_split[SLOT_W-1:0] == SLOT_W'(slot)}};
          end
        end
      end else begin : g_full_mask
        assign row_mask = BANK_DATA_W'({WIDTH{1'b1}});
      end

      assign bank_write = write_en &&
          (write_split[SLOT_W+MACRO_ROW_ADDR_W+:BANK_W] == BANK_W'(bank));
      assign bank_read = read_en && (read_bank == BANK_W'(bank));

      for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
        fakeregfile_128x64 u_macro (
            .rclk(clk),
            .ren_in(bank_read),
            .raddr_in(read_row),
            .rdata_out(bank_read_data[bank][lane*MACRO_ROW_W+:MACRO_ROW_W]),
            .wclk(clk),
            .wen_in(bank_write),
            .waddr_in(write_row),
            .wdata_in(row_data[lane*MACRO_ROW_W+:MACRO_ROW_W]),
            .wmask_in(row_mask[lane*MACRO_ROW_W+:MACRO_ROW_W])
        );
      end
    end

    // Select the read word after the macros with an AND-OR of one-hot ways,
    // so no decode sits between the macro output and read_data. A bank that
    // is not read holds its output, so the select is loaded on reads only and
    // needs no reset.
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_way_bank
      for (genvar slot = 0; slot < SLOTS; slot++) begin : g_way_slot
        assign way_words[bank*SLOTS+slot] = bank_read_data[bank][slot*WIDTH+:WIDTH];
      end
    end

    if (WAYS > 1) begin : g_way_select
      logic [WAYS-1:0] read_way;
      logic [WAYS-1:0] read_way_q;

      for (genvar way = 0; way < WAYS; way++) begin : g_way_decode
        if (SLOTS > 1) begin : g_with_slot
          assign read_way[way] = (read_bank == BANK_W'(way / SLOTS)) &&
              (read_split[SLOT_W-1:0] == SLOT_W'(way % SLOTS));
        end else begin : g_bank_only
          assign read_way[way] = (read_bank == BANK_W'(way));
        end
      end

      always_ff @(posedge clk) begin
        if (read_en) read_way_q <= read_way;
      end

      always_comb begin
        read_data = '0;
        for (int way = 0; way < WAYS; way++) begin
          read_data = read_data | (way_words[way] & {WIDTH{read_way_q[way]}});
        end
      end
    end else begin : g_one_way
      assign read_data = way_words[0];
    end

    // Leave the padding bits of each row unread
    if (SLOTS * WIDTH < BANK_DATA_W) begin : g_padding
      logic [BANKS-1:0] unused_padding;

      for (genvar bank = 0; bank < BANKS; bank++) begin : g_padding_bank
        assign unused_padding[bank] = ^bank_read_data[bank][BANK_DATA_W-1:SLOTS*WIDTH];
      end
    end

  end

  // Check addresses known, equal in every copy and in range, and one way
  // selected per read
  assert property (@(posedge clk) write_en |-> !$isunknown(write_addr))
  else $error("cpn_ram_1r1w: write address unknown");
  assert property (@(posedge clk) write_en |-> write_addr == {WRITE_COPIES{write_addr[0]}})
  else $error("cpn_ram_1r1w: copies of the write address differ");
  assert property (@(posedge clk) read_en |-> !$isunknown(read_addr))
  else $error("cpn_ram_1r1w: read address unknown");

  if (!USE_FLOPS && WAYS > 1) begin : g_way_check
    assert property (@(posedge clk) read_en |=> $onehot(g_macros.g_way_select.read_way_q))
    else $error("cpn_ram_1r1w: read select not one-hot");
  end

  if (DEPTH < (1 << ADDR_W)) begin : g_range_check
    assert property (@(posedge clk) write_en |-> 32'(write_addr[0]) < DEPTH)
    else $error("cpn_ram_1r1w: write address %0d past depth %0d", write_addr[0], DEPTH);
    assert property (@(posedge clk) read_en |-> 32'(read_addr) < DEPTH)
    else $error("cpn_ram_1r1w: read address %0d past depth %0d", read_addr, DEPTH);
  end

endmodule
