// Commit and rollback of the packet buffer

module pkt_rollback
  import cpn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic write_valid,
    input logic write_bit,
    input logic finish,
    input logic bad_in,
    input logic seq_bit,
    input logic out_ready,
    input logic mark
);

  localparam int unsigned DEPTH = 2;
  localparam int unsigned DESC_DEPTH = 2;

  // Every word of a bad packet carries BAD, and one word of a clean packet,
  // chosen by the solver, carries TRACKED. The other bits are carried alike,
  // so VALUE stands for them and the rest are held at zero.
  localparam int unsigned VALUE = 0;
  localparam int unsigned TRACKED = 1;
  localparam int unsigned BAD = WORD_W - 1;

  typedef enum logic [1:0] {
    TRACK_NONE,
    TRACK_WRITTEN,
    TRACK_COMMITTED,
    TRACK_LEFT
  } track_e;

  logic          [                 WORD_W-1:0] write_data;
  logic                                        commit;
  logic                                        rollback;
  cpn_pkt_desc_t                               commit_desc;
  logic          [      $clog2(DEPTH+1)-1:0]   free_words;
  logic          [      $clog2(DEPTH+1)-1:0]   freed_words;
  logic          [$clog2(DESC_DEPTH+1)-1:0]    free_descs;
  logic                                        out_valid;
  cpn_pkt_beat_t                               out_beat;

  logic                                        started = 1'b0;
  logic                                        in_packet;
  logic                                        packet_bad;
  logic                                        bad;
  logic          [                        3:0] packet_words;
  logic                                        out_take;
  logic                                        take;
  track_e                                      track;
  logic                                        track_value;
  logic                                        track_sop;
  logic                                        track_eop;
  logic          [                        3:0] track_position;
  logic                                        track_seq_bit;
  logic          [                  LEN_W-1:0] track_length;
  logic                                        rolled_back;
  logic                                        clean_after_rollback;

  cpn_pkt_buf #(
      .DEPTH     (DEPTH),
      .DESC_DEPTH(DESC_DEPTH)
  ) u_buf (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_valid(write_valid),
      .write_data (write_data),
      .commit     (commit),
      .rollback   (rollback),
      .commit_desc(commit_desc),
      .free_words (free_words),
      .freed_words(freed_words),
      .free_descs (free_descs),
      .out_valid  (out_valid),
      .out_ready  (out_ready),
      .out_beat   (out_beat)
  );

  // Start in reset; rst_n may fall again at any cycle
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Decide each packet's verdict at its first word, as if the framer knew it
  assign bad = in_packet ? packet_bad : bad_in;
  assign commit = finish && !bad;
  assign rollback = finish && bad;

  always_comb begin
    write_data = '0;
    write_data[VALUE] = write_bit;
    write_data[TRACKED] = take;
    write_data[BAD] = bad;
    commit_desc = '0;
    commit_desc.seq[0] = seq_bit;
    commit_desc.length = LEN_W'(packet_words);
  end

  // Write as the framer does: into free space, never in the cycle of a
  // verdict, and at most 15 words a packet
  always_comb begin
    if (rst_n) begin
      if (write_valid) assume (free_words != '0 && packet_words != '1);
      if (finish) assume (!write_valid);
      if (commit) assume (free_descs != '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet <= 1'b0;
      packet_bad <= 1'b0;
      packet_words <= '0;
    end else if (finish) begin
      in_packet <= 1'b0;
      packet_words <= '0;
    end else if (write_valid) begin
      in_packet <= 1'b1;
      packet_bad <= bad;
      packet_words <= packet_words + 4'd1;
    end
  end

  // Follow the tracked word from write to commit, and out
  assign take = write_valid && !bad && mark && track == TRACK_NONE;
  assign out_take = out_valid && out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track <= TRACK_NONE;
      track_value <= 1'b0;
      track_sop <= 1'b0;
      track_eop <= 1'b0;
      track_position <= '0;
      track_seq_bit <= 1'b0;
      track_length <= '0;
    end else if (take) begin
      track <= TRACK_WRITTEN;
      track_value <= write_bit;
      track_sop <= packet_words == '0;
      track_position <= packet_words;
    end else if (track == TRACK_WRITTEN && commit) begin
      track <= TRACK_COMMITTED;
      track_eop <= track_position == packet_words - 4'd1;
      track_seq_bit <= seq_bit;
      track_length <= LEN_W'(packet_words);
    end else if (track == TRACK_COMMITTED && out_take && out_beat.data[TRACKED]) begin
      track <= TRACK_LEFT;
    end
  end

  // No word of a bad packet ever leaves the buffer, and a clean word leaves
  // once, after its commit, whole and with its packet's descriptor
  always_comb begin
    if (rst_n && out_valid && !out_beat.empty) begin
      assert (!out_beat.data[BAD]);
      if (out_beat.data[TRACKED]) begin
        assert (track == TRACK_COMMITTED);
        assert (out_beat.data[VALUE] == track_value);
        assert (out_beat.sop == track_sop && out_beat.eop == track_eop);
        assert (out_beat.desc.seq[0] == track_seq_bit && out_beat.desc.length == track_length);
      end
    end
  end

  // Record what the run reached, for the cover task
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rolled_back <= 1'b0;
      clean_after_rollback <= 1'b0;
    end else begin
      if (rollback && packet_words >= 4'd2) rolled_back <= 1'b1;
      if (rolled_back && out_take && !out_beat.empty && out_beat.eop && !out_beat.sop) begin
        clean_after_rollback <= 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (clean_after_rollback);
      cover (out_take && out_beat.data[TRACKED] && !track_sop && track_eop && rolled_back);
      cover (out_take && out_beat.empty);
      cover (free_words == '0 && rollback);
      cover (free_descs == '0 && out_take && !out_beat.empty);
    end
  end

endmodule
