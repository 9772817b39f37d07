// Network owner in the dispatcher

module net_owner
  import cpn_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           in_valid,
    input cpn_pkt_beat_t                  in_beat,
    input logic                           net_ready,
    input logic                           repair_ready,
    input logic                           mbist_ready,
    input cpn_src_e                       owner,
    input logic                           net_partial,
    input logic                           net_any_active,
    input logic                           net_drained,
    input logic                           net_lbist_run,
    input logic                           lbist_refuse,
    input logic                           config_refuse,
    input logic                           lbist_read_ready,
    input logic          [MAX_NODES-1:0]  sticky_fail,
    input logic          [   WORD_W-1:0]  status_word,
    input logic          [    SEQ_W-1:0]  expected_port,
    input logic          [    SEQ_W-1:0]  expected_mailbox,
    input logic                           req_ready
);

  logic          in_ready;
  logic          net_valid;
  cpn_pkt_beat_t net_beat;
  logic          repair_valid;
  cpn_pkt_beat_t repair_beat;
  logic          mbist_valid;
  cpn_pkt_beat_t mbist_beat;
  logic          abort_pattern;
  logic          sticky_clear;
  logic          req_valid;
  cpn_ctl_req_t  req;
  logic          refused;
  logic          lbist_read_valid;
  cpn_dest_e     lbist_read_dest;

  cpn_dispatch u_dispatch (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_beat(in_beat),
      .net_valid(net_valid),
      .net_ready(net_ready),
      .net_beat(net_beat),
      .repair_valid(repair_valid),
      .repair_ready(repair_ready),
      .repair_beat(repair_beat),
      .mbist_valid(mbist_valid),
      .mbist_ready(mbist_ready),
      .mbist_beat(mbist_beat),
      .net_owner(owner),
      .abort_pattern(abort_pattern),
      .net_partial(net_partial),
      .net_any_active(net_any_active),
      .net_drained(net_drained),
      .net_lbist_run(net_lbist_run),
      .lbist_refuse(lbist_refuse),
      .config_refuse(config_refuse),
      .sticky_fail(sticky_fail),
      .sticky_clear(sticky_clear),
      .lbist_read_valid(lbist_read_valid),
      .lbist_read_ready(lbist_read_ready),
      .lbist_read_dest(lbist_read_dest),
      .status_word(status_word),
      .expected_port(expected_port),
      .expected_mailbox(expected_mailbox),
      .req_valid(req_valid),
      .req_ready(req_ready),
      .req(req),
      .refused(refused)
  );

  logic started = 1'b0;
  logic live;
  logic in_take;
  logic net_take;
  logic scan_type;

  always_ff @(posedge clk) started <= 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live <= 1'b0;
    else live <= 1'b1;
  end

  assign in_take = in_valid && in_ready;
  assign net_take = net_valid && net_ready;
  assign scan_type = in_beat.desc.ptype inside {PKT_STREAM, PKT_CONFIG, PKT_LBIST};

  // Committed packets: sop on the first beat only, one descriptor per packet,
  // and a beat on offer held until taken
  logic          in_open;
  cpn_pkt_desc_t open_desc;
  logic          offered;
  cpn_pkt_beat_t offered_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_open <= 1'b0;
      open_desc <= '0;
    end else if (in_take) begin
      in_open <= !in_beat.eop;
      open_desc <= in_beat.desc;
    end
  end

  always_ff @(posedge clk) begin
    offered <= rst_n && in_valid && !in_ready;
    offered_beat <= in_beat;
  end

  // The network state moves only when the root takes a word, and an abort
  // clears net_partial at the edge that ends it
  logic net_take_before;
  logic abort_before;
  logic partial_before;
  logic active_before;
  logic run_before;
  logic lbist_end_before;

  always_ff @(posedge clk) begin
    net_take_before <= net_take;
    abort_before <= abort_pattern;
    partial_before <= net_partial;
    active_before <= net_any_active;
    run_before <= net_lbist_run;
    lbist_end_before <= net_take && net_beat.eop && net_beat.desc.ptype == PKT_LBIST;
  end

  always_comb begin
    if (!started) assume (!rst_n);
    if (started && rst_n) begin
      if (in_valid) assume (in_beat.sop == !in_open);
      if (in_valid && in_open) assume (in_beat.desc == open_desc);
      if (offered) assume (in_valid && in_beat == offered_beat);
      if (!live) assume (!net_partial && !net_any_active && !net_lbist_run);
      // a run starts only at a word the root takes, and no pattern is
      // partly sent during it
      if (net_lbist_run && !run_before) assume (lbist_end_before);
      if (net_lbist_run) assume (!net_partial);
      if (live && !net_take_before) begin
        assume (net_any_active == active_before);
        if (abort_before) assume (!net_partial);
        else assume (net_partial == partial_before);
      end
    end
  end

  // Owners seen since the last STREAM or CONFIG was judged, whether the
  // owner held still in that time, and the source of the last network data
  logic [1:0] owners_seen;
  logic       owner_steady;
  cpn_src_e   owner_before;
  logic       net_sent;
  cpn_src_e   net_source;
  logic       net_open;
  logic       judged;
  logic       run_seen;

  assign judged = in_take && in_beat.sop && scan_type;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owners_seen <= '0;
      owner_steady <= 1'b0;
      owner_before <= SRC_PORT;
      net_sent <= 1'b0;
      net_source <= SRC_PORT;
      net_open <= 1'b0;
      run_seen <= 1'b0;
    end else begin
      owner_before <= owner;
      run_seen <= !judged && (run_seen || net_lbist_run);
      if (judged) begin
        owners_seen <= 2'b1 << owner;
        owner_steady <= 1'b1;
      end else begin
        owners_seen <= owners_seen | (2'b1 << owner);
        if (owner != owner_before) owner_steady <= 1'b0;
      end
      if (net_take) begin
        net_sent <= 1'b1;
        net_source <= net_beat.desc.src;
        net_open <= !net_beat.eop;
      end
    end
  end

  // Track the changes of owner. A change made inside a packet, or between
  // packets with no head on offer, must take effect before the next head,
  // while one made with a head waiting may fall on either side of it.
  logic owner_moved;
  logic owner_moved_firm;
  logic head_new;
  logic head_fresh;
  logic head_fresh_q;
  logic head_after_firm;
  logic head_after_firm_q;
  logic change_open;
  logic change_open_q;
  logic firm_open;
  logic firm_open_q;
  logic aborted_since;
  logic aborted_since_q;

  assign owner_moved = owner != owner_before;
  assign owner_moved_firm = owner_moved && (in_open || !offered);
  assign head_new = in_valid && in_beat.sop && !offered;
  assign head_fresh = head_new || !owner_moved && head_fresh_q;
  assign head_after_firm = head_new || !owner_moved_firm && head_after_firm_q;
  assign change_open = owner_moved || change_open_q;
  assign firm_open = owner_moved_firm || firm_open_q;
  assign aborted_since = abort_pattern || !owner_moved_firm && aborted_since_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_fresh_q <= 1'b0;
      head_after_firm_q <= 1'b0;
      change_open_q <= 1'b0;
      firm_open_q <= 1'b0;
      aborted_since_q <= 1'b0;
    end else begin
      head_fresh_q <= head_fresh;
      head_after_firm_q <= head_after_firm;
      change_open_q <= change_open && !(in_take && in_beat.sop && head_fresh);
      firm_open_q <= firm_open && !(in_take && in_beat.sop && head_after_firm);
      aborted_since_q <= aborted_since;
    end
  end

  // The decision taken at the first beat of a scan packet
  logic to_net;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) to_net <= 1'b0;
    else if (in_take && in_beat.sop) to_net <= net_valid;
  end

  logic steady_owner;

  assign steady_owner = owner_steady && owner == owner_before;

  always_comb begin
    if (started && rst_n) begin
      // a scan packet goes to the network only from an owner of the network
      // since the last judged one
      if (net_take && net_beat.sop) assert (owners_seen[net_beat.desc.src] ||
                                            owner == net_beat.desc.src);
      // a source that held the network all along is never refused for it
      if (judged && steady_owner && in_beat.desc.src == owner && !net_lbist_run && !run_seen &&
          (in_beat.desc.ptype == PKT_STREAM ? net_any_active :
           in_beat.desc.ptype == PKT_CONFIG && !net_partial))
        assert (net_valid);
      // and another source never finds a pattern partly sent
      if (net_take && net_beat.sop && net_sent && net_beat.desc.src != net_source)
        assert (!net_partial);
      // a packet goes whole to the network or not at all
      if (in_take && !in_beat.sop && scan_type) assert (net_valid == to_net);
      if (net_valid) assert (in_valid && scan_type);
      // a packet offered after the last change is judged under the owner
      // of the last write, and one from that owner is never refused for it
      if (judged && head_fresh && net_valid) assert (in_beat.desc.src == owner);
      if (judged && head_fresh && in_beat.desc.src == owner && !net_lbist_run && !run_seen &&
          (in_beat.desc.ptype == PKT_STREAM ? net_any_active :
           in_beat.desc.ptype == PKT_CONFIG && !net_partial))
        assert (net_valid);
      // every change, away and back included, ends a partly sent pattern or
      // a run before a packet offered after it starts
      if (in_take && in_beat.sop && head_after_firm && firm_open) begin
        assert (!net_partial);
        if (net_lbist_run) assert (aborted_since);
      end
      // an abort is a one-cycle pulse between packets, in a cycle with no
      // network word, only for a partly sent pattern or a logic BIST run,
      // and for a pattern only once after some change of owner
      if (abort_pattern) begin
        assert (!net_valid && !net_open && !in_open);
        assert ((net_partial || net_lbist_run) && net_sent);
        if (!net_lbist_run) assert (change_open && !abort_before);
      end
    end
  end

  // Show an owner switch that aborts a pattern and the new owner's STREAM
  // that follows, a refusal of the old owner, a waiting packet judged
  // under the old owner after the owner changed, a pattern aborted by a
  // change away and back, and a packet started after a change during a run
  logic aborted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) aborted <= 1'b0;
    else if (abort_pattern) aborted <= 1'b1;
  end

  always_comb begin
    if (started && rst_n) begin
      cover (abort_pattern);
      cover (aborted && net_take && net_beat.sop && net_beat.desc.src == SRC_MAILBOX &&
             net_beat.desc.ptype == PKT_STREAM);
      cover (refused && in_beat.desc.src == SRC_PORT && in_beat.desc.ptype == PKT_CONFIG &&
             owner == SRC_MAILBOX && net_sent);
      cover (net_take && net_beat.sop && net_beat.desc.src != owner);
      cover (abort_pattern && !net_lbist_run && owner == net_source);
      cover (in_take && in_beat.sop && head_after_firm && firm_open && net_lbist_run);
    end
  end

endmodule
