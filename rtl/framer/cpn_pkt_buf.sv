// Commit buffer of ingress payload words

module cpn_pkt_buf
  import cpn_pkg::*;
#(
    parameter int unsigned DEPTH = 2048,
    parameter int unsigned DESC_DEPTH = 16
) (
    input  logic                                     clk,
    // Assertions read the reset in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                     rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // Speculative writes from the framer
    input  logic                                     write_valid,
    input  logic          [              WORD_W-1:0] write_data,
    input  logic                                     commit,
    input  logic                                     rollback,
    input  cpn_pkt_desc_t                            commit_desc,
    output logic          [     $clog2(DEPTH+1)-1:0] free_words,
    output logic          [     $clog2(DEPTH+1)-1:0] freed_words,
    output logic          [$clog2(DESC_DEPTH+1)-1:0] free_descs,
    // Committed packets to the dispatcher
    output logic                                     out_valid,
    input  logic                                     out_ready,
    output cpn_pkt_beat_t                            out_beat
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned PTR_W = ADDR_W + 1;
  localparam int unsigned DESC_COUNT_W = $clog2(DESC_DEPTH + 1);
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned RAM_BANK_WORDS = 256;
  localparam int unsigned RAM_COPIES = (DEPTH + RAM_BANK_WORDS - 1) / RAM_BANK_WORDS;

  typedef struct packed {
    cpn_pkt_desc_t desc;
    logic          sop;
    logic          eop;
    logic          empty;
  } beat_meta_t;

  // Pointers carry one wrap bit
  logic          [       PTR_W-1:0]             write_ptr;
  logic          [       PTR_W-1:0]             commit_ptr;
  logic          [       PTR_W-1:0]             read_ptr;
  logic          [       PTR_W-1:0]             used;

  // Descriptor queue
  logic                                         desc_in_ready;
  logic                                         desc_valid;
  logic                                         desc_pop;
  cpn_pkt_desc_t                                desc_head;
  logic          [DESC_COUNT_W-1:0]             desc_count;

  // Read side
  logic                                         reading;
  logic          [         LEN_W:0]             read_left;
  logic                                         issue;
  logic                                         issue_sop;
  logic                                         issue_eop;
  logic                                         issue_empty;
  cpn_pkt_desc_t                                issue_desc;
  logic                                         read_pending;
  beat_meta_t                                   pending_meta;
  logic          [      WORD_W-1:0]             read_data;
  logic                                         out_fifo_ready;
  logic          [ OUT_COUNT_W-1:0]             out_count;
  logic                                         room;

  // Copies of the write pointer drive the RAM alone, one for each bank of
  // RAM_BANK_WORDS words, so the pointer arithmetic does not wait on the
  // buffer trees of the macros' write masks and no one register drives the
  // masks of every bank. Synthesis must keep the copies apart from each
  // other and from their twin.
  (* keep = "true" *)
  logic          [  RAM_COPIES-1:0][ADDR_W-1:0] ram_write_addr;

  // Payload RAM
  cpn_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(DEPTH),
      .WRITE_COPIES(RAM_COPIES)
  ) u_ram (
      .clk(clk),
      .write_en(write_valid),
      .write_addr(ram_write_addr),
      .write_data(write_data),
      .read_en(issue && !issue_empty),
      .read_addr(read_ptr[ADDR_W-1:0]),
      .read_data(read_data)
  );

  // Move the write side
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr  <= '0;
      commit_ptr <= '0;
    end else begin
      if (rollback) write_ptr <= commit_ptr;
      else if (write_valid) write_ptr <= write_ptr + PTR_W'(1);
      if (commit) commit_ptr <= write_ptr;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ram_write_addr <= '0;
    else if (rollback) ram_write_addr <= {RAM_COPIES{commit_ptr[ADDR_W-1:0]}};
    else if (write_valid) ram_write_addr <= {RAM_COPIES{write_ptr[ADDR_W-1:0] + ADDR_W'(1)}};
  end

  assign used = write_ptr - read_ptr;
  assign free_words = ($clog2(DEPTH + 1))'(DEPTH) - ($clog2(DEPTH + 1))'(used);
  assign free_descs = DESC_COUNT_W'(DESC_DEPTH) - desc_count;

  // Report words freed by reads and rollbacks, one cycle late
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) freed_words <= '0;
    else
      freed_words <= (rollback ? ($clog2(
          DEPTH + 1
      ))'(write_ptr - commit_ptr) : '0) + ($clog2(
          DEPTH + 1
      ))'(issue && !issue_empty);
  end

  // Committed packets in order
  cpn_fifo #(
      .T(cpn_pkt_desc_t),
      .DEPTH(DESC_DEPTH)
  ) u_desc_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(commit),
      .in_ready(desc_in_ready),
      .in_data(commit_desc),
      .out_valid(desc_valid),
      .out_ready(desc_pop),
      .out_data(desc_head),
      .count(desc_count)
  );

  // Issue one read a cycle while the output queue has room for it
  assign room = (OUT_COUNT_W'(read_pending) + out_count) < OUT_COUNT_W'(OUT_DEPTH - 1);
  assign issue = room && (reading || desc_valid);
  assign issue_desc = reading ? pending_meta.desc : desc_head;
  assign issue_sop = !reading;
  assign issue_empty = !reading && desc_head.length == '0;
  assign issue_eop = reading ? (read_left == (LEN_W + 1)'(1)) : (desc_head.length <= LEN_W'(1));
  assign desc_pop = issue && !reading;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading <= 1'b0;
      read_left <= '0;
      read_ptr <= '0;
      read_pending <= 1'b0;
      pending_meta <= '0;
    end else begin
      read_pending <= issue;
      if (issue) begin
        pending_meta <= '{desc: issue_desc, sop: issue_sop, eop: issue_eop, empty: issue_empty};
        if (!issue_empty) read_ptr <= read_ptr + PTR_W'(1);
        if (issue_eop) begin
          reading <= 1'b0;
        end else if (!reading) begin
          reading   <= 1'b1;
          read_left <= (LEN_W + 1)'(desc_head.length) - (LEN_W + 1)'(1);
        end else begin
          read_left <= read_left - (LEN_W + 1)'(1);
        end
      end
    end
  end

  // Join the read data with its beat fields
  cpn_fifo #(
      .T(cpn_pkt_beat_t),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(read_pending),
      .in_ready(out_fifo_ready),
      .in_data({
        pending_meta.desc,
        pending_meta.sop,
        pending_meta.eop,
        pending_meta.empty,
        pending_meta.empty ? '0 : read_data
      }),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data(out_beat),
      .count(out_count)
  );

  // Pointer order on the ring: read, commit, write
  assert property (@(posedge clk) disable iff (!rst_n) (commit_ptr - read_ptr) <= (write_ptr - read_ptr))
  else $error("cpn_pkt_buf: commit pointer passed the write pointer");
  assert property (@(posedge clk) disable iff (!rst_n) used <= PTR_W'(DEPTH))
  else $error("cpn_pkt_buf: buffer overfilled");
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && !issue_empty |-> read_ptr != commit_ptr)
  else $error("cpn_pkt_buf: read passed the commit pointer");
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_write_addr == {RAM_COPIES{write_ptr[ADDR_W-1:0]}})
  else $error("cpn_pkt_buf: RAM write address left the write pointer");
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> used != PTR_W'(DEPTH))
  else $error("cpn_pkt_buf: write into a full buffer");
  assert property (@(posedge clk) disable iff (!rst_n)
      rollback |=> write_ptr == commit_ptr && commit_ptr == $past(
      commit_ptr
  ))
  else $error("cpn_pkt_buf: rollback touched committed words");
  assert property (@(posedge clk) disable iff (!rst_n) !(commit && rollback))
  else $error("cpn_pkt_buf: commit and rollback together");
  assert property (@(posedge clk) disable iff (!rst_n) (commit || rollback) |-> !write_valid)
  else $error("cpn_pkt_buf: write in the cycle of a verdict");
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> desc_in_ready)
  else $error("cpn_pkt_buf: descriptor queue full at commit");
  assert property (@(posedge clk) disable iff (!rst_n) read_pending |-> out_fifo_ready)
  else $error("cpn_pkt_buf: read data without room");
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid)
  else $error("cpn_pkt_buf: output valid dropped while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> $stable(
      out_beat
  ))
  else $error("cpn_pkt_buf: output beat changed while stalled");

endmodule
