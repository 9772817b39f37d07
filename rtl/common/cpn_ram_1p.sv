// RAM wrapper, one port

module cpn_ram_1p #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 512
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     write_en,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] write_data,
    output logic [        WIDTH-1:0] read_data
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam bit USE_FLOPS = WIDTH * DEPTH <= FLOP_MAX_BITS;

  // SRAM macro geometry
  localparam int unsigned MACRO_WORDS = 256;
  localparam int unsigned MACRO_ADDR_W = 8;
  localparam int unsigned MACRO_WORD_W = 64;

  // The macro has no write mask, so every word gets whole macro words
  localparam int unsigned LANES = (WIDTH + MACRO_WORD_W - 1) / MACRO_WORD_W;
  localparam int unsigned BANK_DATA_W = LANES * MACRO_WORD_W;
  localparam int unsigned BANKS = (DEPTH + MACRO_WORDS - 1) / MACRO_WORDS;
  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned SPLIT_ADDR_W = MACRO_ADDR_W + BANK_W;

  if (USE_FLOPS) begin : g_flops

    // Read data appears the cycle after a read; a write leaves it unchanged
    logic [WIDTH-1:0] storage[DEPTH];

    always_ff @(posedge clk) begin
      if (en) begin
        if (write_en) storage[addr] <= write_data;
        else read_data <= storage[addr];
      end
    end

  end else begin : g_macros

    logic [SPLIT_ADDR_W-1:0] split_addr;
    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [BANK_W-1:0] bank_sel;
    logic [BANK_DATA_W-1:0] bank_write_data;
    logic [BANK_DATA_W-1:0] bank_read_data[BANKS];
    logic [BANK_DATA_W-1:0] selected_word;
    logic read_q;
    logic [WIDTH-1:0] read_hold;

    // Split the address into bank and macro word
    assign split_addr = SPLIT_ADDR_W'(addr);
    assign macro_addr = split_addr[MACRO_ADDR_W-1:0];
    assign bank_sel = split_addr[MACRO_ADDR_W+:BANK_W];
    assign bank_write_data = BANK_DATA_W'(write_data);

    // Tile the macros in depth (banks) and width (lanes)
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      logic bank_enable;

      assign bank_enable = en && (bank_sel == BANK_W'(bank));

      for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
        fakeram_256x64 u_macro (
            .clk(clk),
            .ce_in(bank_enable),
            .we_in(write_en),
            .addr_in(macro_addr),
            .wd_in(bank_write_data[lane*MACRO_WORD_W+:MACRO_WORD_W]),
            .rd_out(bank_read_data[bank][lane*MACRO_WORD_W+:MACRO_WORD_W])
        );
      end
    end

    // Select the read word after the macros
    if (BANKS > 1) begin : g_bank_select
      logic [BANK_W-1:0] read_bank_q;

      always_ff @(posedge clk) begin
        if (en && !write_en) read_bank_q <= bank_sel;
      end

      assign selected_word = bank_read_data[read_bank_q];
    end else begin : g_one_bank
      assign selected_word = bank_read_data[0];
    end

    // Hold the read word past later writes. The macro output is not defined
    // after a write, so the word is taken from the macro only in the cycle
    // after the read and from the hold register afterwards.
    always_ff @(posedge clk) begin
      read_q <= en && !write_en;
    end

    always_ff @(posedge clk) begin
      if (read_q) read_hold <= selected_word[WIDTH-1:0];
    end

    assign read_data = read_q ? selected_word[WIDTH-1:0] : read_hold;

    // Leave the padding bits of each word unread
    if (WIDTH < BANK_DATA_W) begin : g_padding
      logic unused_padding;

      assign unused_padding = ^selected_word[BANK_DATA_W-1:WIDTH];
    end

  end

  // Check the access known and the address in range
  assert property (@(posedge clk) en |-> !$isunknown({write_en, addr}))
  else $error("cpn_ram_1p: access with an unknown direction or address");

  if (DEPTH < (1 << ADDR_W)) begin : g_range_check
    assert property (@(posedge clk) en |-> 32'(addr) < DEPTH)
    else $error("cpn_ram_1p: address %0d past depth %0d", addr, DEPTH);
  end

endmodule
