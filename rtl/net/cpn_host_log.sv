// Scan host failure log

module cpn_host_log
  import cpn_pkg::*;
#(
    parameter cpn_cfg_t CFG = CPN_CFG_DEFAULT,
    parameter int unsigned INDEX = 0
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      clear_valid,
    input  logic                                      clear_bank,
    input  logic                                      write_valid,
    input  logic                                      write_bank,
    input  logic              [     SHIFT_W-1:0]      write_index,
    input  logic              [             4:0]      write_channel,
    input  logic              [MAX_CHANNELS-1:0]      write_xor,
    input  logic                                      write_compacted,
    input  cpn_log_req_t                              read_req,
    input  cpn_lbist_status_t                         lbist_status,
    input  logic              [      WORD_W-1:0]      lbist_signature,
    output logic              [      WORD_W-1:0]      read_word,
    output logic              [             1:0][4:0] count
);

  localparam int unsigned DEPTH = CFG.log_depth;
  localparam int unsigned ENTRY_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [15:0] OVERFLOW_MAX = 16'hFFFF;

  typedef struct packed {
    logic                    compacted;
    logic [SHIFT_W-1:0]      index;
    logic [4:0]              channel;
    logic [MAX_CHANNELS-1:0] xor_vector;
  } entry_t;

  entry_t                        entries       [2] [DEPTH];
  logic   [           1:0][15:0] overflow;
  logic                          full          [2];
  logic   [LOG_ITEM_W-1:0]       item_less_one;
  logic   [LOG_ITEM_W-2:0]       read_entry;
  logic   [    WORD_W-1:0]       word_next;
  logic                          selected;

  // Count entries and overflow per bank
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    assign full[bank] = (count[bank] == 5'(DEPTH));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count[bank] <= '0;
        overflow[bank] <= '0;
      end else if (clear_valid && clear_bank == bank[0]) begin
        count[bank] <= '0;
        overflow[bank] <= '0;
      end else if (write_valid && write_bank == bank[0]) begin
        if (!full[bank]) count[bank] <= count[bank] + 5'd1;
        else if (overflow[bank] != OVERFLOW_MAX) overflow[bank] <= overflow[bank] + 16'd1;
      end
    end

    // Store entries; contents need no reset
    always_ff @(posedge clk) begin
      if (write_valid && write_bank == bank[0] && !full[bank]) begin
        entries[bank][count[bank][ENTRY_W-1:0]] <= '{
            compacted: write_compacted,
            index: write_index,
            channel: write_channel,
            xor_vector: write_xor
        };
      end
    end
  end

  // Select the requested word
  assign item_less_one = read_req.item - LOG_ITEM_W'(1);
  assign read_entry = item_less_one[LOG_ITEM_W-1:1];
  assign selected = read_req.valid && (read_req.host == NODE_W'(INDEX));

  always_comb begin
    entry_t entry;
    entry = entries[read_req.bank][read_entry[ENTRY_W-1:0]];
    if (read_req.item == LOG_ITEM_LBIST_STATUS) begin
      word_next = lbist_status;
    end else if (read_req.item == LOG_ITEM_LBIST_SIGNATURE) begin
      word_next = lbist_signature;
    end else if (read_req.item == '0) begin
      word_next = {overflow[read_req.bank], 3'b000, count[read_req.bank], 2'b00, NODE_W'(INDEX)};
    end else if (!item_less_one[0]) begin
      word_next = {10'd0, entry.compacted, entry.channel, entry.index};
    end else begin
      word_next = entry.xor_vector;
    end
  end

  // Drive zero unless selected, for the OR tree
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_word <= '0;
    else read_word <= selected ? word_next : '0;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      !(clear_valid && write_valid && clear_bank == write_bank))
  else $error("cpn_host_log %0d: clear and write meet on one bank", INDEX);
  assert property (@(posedge clk) disable iff (!rst_n)
      count[0] <= 5'(DEPTH) && count[1] <= 5'(DEPTH));
  assert property (@(posedge clk) disable iff (!rst_n)
      selected && read_req.item != '0 && read_req.item < LOG_ITEM_LBIST_STATUS |->
      read_entry < (LOG_ITEM_W-1)'(DEPTH))
  else $error("cpn_host_log %0d: read past the log depth", INDEX);
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> write_xor[write_channel] &&
      (write_xor & ~({MAX_CHANNELS{1'b1}} << write_channel)) == '0)
  else $error("cpn_host_log %0d: channel is not the lowest failing bit", INDEX);
  assert property (@(posedge clk) disable iff (!rst_n) write_valid && write_compacted |->
      write_xor[MAX_CHANNELS-1:2*COMPACT_OUTPUTS] == '0 && write_xor[COMPACT_OUTPUTS-1:0] != '0)
  else $error("cpn_host_log %0d: compacted entry outside its output fields", INDEX);

endmodule
