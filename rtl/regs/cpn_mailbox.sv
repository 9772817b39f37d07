// Packet mailbox, one packet in and whole responses out

module cpn_mailbox
  import cpn_pkg::*;
(
    input  logic                     clk,
    // Assertions read the reset in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                     rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // incoming packet from the register file
    input  logic                     in_push,
    input  logic [       WORD_W-1:0] in_push_data,
    input  logic                     in_offer,
    input  logic                     in_clear,
    output logic                     in_error,
    output logic [  MBX_LEVEL_W-1:0] in_level,
    output logic                     in_busy,
    output logic                     in_overrun,
    // offered packet to the framer
    output logic                     mbx_valid,
    input  logic                     mbx_ready,
    output logic [       WORD_W-1:0] mbx_data,
    output logic                     mbx_last,
    // responses from the response framer
    input  logic                     mbx_rsp_valid,
    output logic                     mbx_rsp_ready,
    input  logic [       WORD_W-1:0] mbx_rsp_data,
    input  logic                     mbx_rsp_last,
    // response words to the register file
    input  logic                     out_pop,
    output logic                     out_empty,
    output logic                     out_pop_valid,
    output logic [       WORD_W-1:0] out_pop_data,
    output logic [  MBX_LEVEL_W-1:0] out_level,
    output logic [MBX_PACKETS_W-1:0] out_packets,
    output logic                     out_dropped
);

  localparam int unsigned WORDS = MAILBOX_WORDS;
  localparam int unsigned ADDR_W = $clog2(WORDS);
  localparam int unsigned LEVEL_W = MBX_LEVEL_W;
  localparam int unsigned PACKET_COUNT_W = MBX_PACKETS_W;
  localparam int unsigned STAGE_W = WORD_W + 1;

  typedef logic [LEVEL_W-1:0] level_t;

  // ---------------------------------------------------------------------------
  // Incoming packet
  // ---------------------------------------------------------------------------

  level_t in_count;
  level_t in_issued;
  logic   in_full;
  logic   push_accept;
  logic   offer_accept;
  logic   clear_accept;
  logic   offer_discard;

  assign in_full = (in_count == level_t'(WORDS));

  // Decide each command. CLEAR wins over OFFER in one write.
  assign clear_accept = in_clear && !in_busy;
  assign offer_accept = in_offer && !in_clear && !in_busy && !in_overrun && (in_count != '0);
  assign offer_discard = in_offer && !in_clear && !in_busy && in_overrun;
  assign push_accept = in_push && !in_busy && !in_full;
  assign in_error = (in_push && !push_accept) ||
      (in_offer && !in_clear && !offer_accept) ||
      (in_clear && !clear_accept);

  // Read the offered packet through a two-entry stage
  logic               read_issue;
  logic               read_inflight;
  logic               read_last;
  logic               read_last_q;
  logic [ ADDR_W-1:0] read_addr;
  logic [ WORD_W-1:0] in_ram_data;
  logic [STAGE_W-1:0] stage_in;
  logic [STAGE_W-1:0] stage_out;
  logic [        1:0] stage_count;
  logic               stage_pop;
  logic               stage_ready;
  logic               taken_last;

  assign stage_pop = mbx_valid && mbx_ready;
  assign read_issue = in_busy && (in_issued != in_count) &&
      ((3'(stage_count) + 3'(read_inflight) - 3'(stage_pop)) < 3'd2);
  assign read_addr = in_issued[ADDR_W-1:0];
  assign read_last = (in_issued == in_count - 1'b1);
  assign taken_last = stage_pop && mbx_last;

  cpn_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(WORDS)
  ) u_in_ram (
      .clk(clk),
      .write_en(push_accept),
      .write_addr(in_count[ADDR_W-1:0]),
      .write_data(in_push_data),
      .read_en(read_issue),
      .read_addr(read_addr),
      .read_data(in_ram_data)
  );

  assign stage_in = {read_last_q, in_ram_data};

  cpn_fifo #(
      .T(logic [STAGE_W-1:0]),
      .DEPTH(2)
  ) u_in_stage (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(read_inflight),
      .in_ready(stage_ready),
      .in_data(stage_in),
      .out_valid(mbx_valid),
      .out_ready(mbx_ready),
      .out_data(stage_out),
      .count(stage_count)
  );

  assign mbx_last = stage_out[WORD_W];
  assign mbx_data = stage_out[WORD_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_count <= '0;
      in_issued <= '0;
      in_busy <= 1'b0;
      in_overrun <= 1'b0;
      read_inflight <= 1'b0;
      read_last_q <= 1'b0;
    end else begin
      read_inflight <= read_issue;
      if (read_issue) begin
        read_last_q <= read_last;
        in_issued   <= in_issued + 1'b1;
      end

      // Track the packet being filled
      if (push_accept) in_count <= in_count + 1'b1;
      if (in_push && !in_busy && in_full) in_overrun <= 1'b1;
      if (clear_accept || offer_discard) begin
        in_count   <= '0;
        in_overrun <= 1'b0;
      end

      // Offer, then return to filling after the last word
      if (offer_accept) begin
        in_busy   <= 1'b1;
        in_issued <= '0;
      end
      if (taken_last) begin
        in_busy  <= 1'b0;
        in_count <= '0;
      end
    end
  end

  assign in_level = in_count;

  // ---------------------------------------------------------------------------
  // Outgoing responses
  // ---------------------------------------------------------------------------

  level_t write_ptr;
  level_t commit_ptr;
  level_t read_ptr;
  logic dropping;
  logic out_live;
  logic rsp_take;
  logic rsp_room;
  logic rsp_store;
  logic pop_accept;
  logic pop_pending;
  logic [STAGE_W-1:0] out_ram_data;
  logic [PACKET_COUNT_W-1:0] packets;

  assign mbx_rsp_ready = out_live;
  assign rsp_take = mbx_rsp_valid && mbx_rsp_ready;
  assign rsp_room = ((write_ptr - read_ptr) != level_t'(WORDS));
  assign rsp_store = rsp_take && !dropping && rsp_room;
  assign out_level = commit_ptr - read_ptr;
  assign out_empty = (out_level == '0);
  assign pop_accept = out_pop && !out_empty;

  cpn_ram_1r1w #(
      .WIDTH(STAGE_W),
      .DEPTH(WORDS)
  ) u_out_ram (
      .clk(clk),
      .write_en(rsp_store),
      .write_addr(write_ptr[ADDR_W-1:0]),
      .write_data({mbx_rsp_last, mbx_rsp_data}),
      .read_en(pop_accept),
      .read_addr(read_ptr[ADDR_W-1:0]),
      .read_data(out_ram_data)
  );

  // Store responses speculatively and commit each at its last word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_live <= 1'b0;
      write_ptr <= '0;
      commit_ptr <= '0;
      read_ptr <= '0;
      dropping <= 1'b0;
      out_dropped <= 1'b0;
      pop_pending <= 1'b0;
      packets <= '0;
    end else begin
      out_live <= 1'b1;
      out_dropped <= 1'b0;
      pop_pending <= pop_accept;
      if (pop_accept) read_ptr <= read_ptr + 1'b1;

      if (rsp_take) begin
        if (mbx_rsp_last) begin
          if (rsp_store) begin
            write_ptr  <= write_ptr + 1'b1;
            commit_ptr <= write_ptr + 1'b1;
          end else begin
            write_ptr   <= commit_ptr;
            out_dropped <= 1'b1;
          end
          dropping <= 1'b0;
        end else if (rsp_store) begin
          write_ptr <= write_ptr + 1'b1;
        end else begin
          dropping <= 1'b1;
        end
      end

      // Count whole responses in and out
      packets <= packets + PACKET_COUNT_W'(rsp_store && mbx_rsp_last) -
          PACKET_COUNT_W'(pop_pending && out_ram_data[WORD_W]);
    end
  end

  assign out_pop_valid = pop_pending;
  assign out_pop_data  = out_ram_data[WORD_W-1:0];
  assign out_packets   = packets;

  // Handshakes and bounds
  assert property (@(posedge clk) disable iff (!rst_n) mbx_valid && !mbx_ready |=> mbx_valid)
  else $error("cpn_mailbox: offered word withdrawn");

  assert property (@(posedge clk) disable iff (!rst_n) read_inflight |-> stage_ready)
  else $error("cpn_mailbox: read stage overflow");

  assert property (@(posedge clk) disable iff (!rst_n) mbx_valid |-> in_busy)
  else $error("cpn_mailbox: word offered outside an offer");

  assert property (@(posedge clk) disable iff (!rst_n) in_count <= level_t'(WORDS))
  else $error("cpn_mailbox: incoming packet over its size");

  assert property (@(posedge clk) disable iff (!rst_n) (write_ptr - read_ptr) <= level_t'(WORDS))
  else $error("cpn_mailbox: outgoing overflow");

  assert property (@(posedge clk) disable iff (!rst_n) (commit_ptr - read_ptr) <= (write_ptr - read_ptr))
  else $error("cpn_mailbox: commit pointer past the write pointer");

  assert property (@(posedge clk) disable iff (!rst_n) in_busy |-> !push_accept)
  else $error("cpn_mailbox: push into an offered packet");

endmodule
