// Logic BIST run window of the network root

module root_lbist
  import cpn_pkg::*;
#(
    parameter bit FIXED_INPUTS = 1'b0
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 pkt_valid,
    input cpn_pkt_beat_t        pkt,
    input logic                 abort_pattern,
    input logic [PATTERN_W-1:0] logs_done,
    input logic                 busy_any,
    input logic                 lbist_reading,
    input logic                 done_ready
);

  // Two nodes on an 8-bit bus
  function automatic cpn_cfg_t root_lbist_cfg();
    cpn_cfg_t cfg;
    cfg = CPN_CFG_DEFAULT;
    cfg.num_nodes = 2;
    cfg.bus_width = 8;
    return cfg;
  endfunction

  localparam cpn_cfg_t CFG = root_lbist_cfg();

  logic                 pkt_ready;
  cpn_net_bus_t         bus_out;
  logic                 net_partial;
  logic                 net_any_active;
  logic                 net_drained;
  logic                 net_lbist_run;
  logic                 lbist_refuse;
  logic                 config_refuse;
  logic                 done_valid;
  logic [MAX_NODES-1:0] done_map;

  cpn_net_root #(
      .CFG(CFG)
  ) u_root (
      .clk(clk),
      .rst_n(rst_n),
      .pkt_valid(pkt_valid),
      .pkt_ready(pkt_ready),
      .pkt(pkt),
      .abort_pattern(abort_pattern),
      .logs_done(logs_done),
      .bus_out(bus_out),
      .net_partial(net_partial),
      .net_any_active(net_any_active),
      .net_drained(net_drained),
      .busy_any(busy_any),
      .lbist_reading(lbist_reading),
      .net_lbist_run(net_lbist_run),
      .lbist_refuse(lbist_refuse),
      .config_refuse(config_refuse),
      .done_valid(done_valid),
      .done_ready(done_ready),
      .done_map(done_map)
  );

  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  // Follow the dispatcher's packet framing
  logic          in_packet;
  cpn_pkt_desc_t packet_desc;
  logic          stalled;
  cpn_pkt_beat_t held;
  logic          accept;
  logic [3:0]    word;

  assign accept = pkt_valid && pkt_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet <= 1'b0;
      word <= '0;
      packet_desc <= '0;
      stalled <= 1'b0;
      held <= '0;
    end else begin
      stalled <= pkt_valid && !pkt_ready;
      held <= pkt;
      if (accept) begin
        in_packet <= !pkt.eop;
        word <= pkt.eop ? '0 : word + 4'd1;
        if (pkt.sop) packet_desc <= pkt.desc;
      end
    end
  end

  // Offer packets as the dispatcher does: whole, held while stalled, STREAM
  // only with an active node, CONFIG and LBIST only between patterns, no
  // scan packet and no LBIST during a run, and LBIST only at the lengths it
  // lets through. The abort comes between packets.
  always_comb begin
    if (!started) assume (!rst_n);
    // Reset the cover task once and keep the merger's reads away from it
    if (FIXED_INPUTS && started) assume (rst_n && !lbist_reading);
    if (rst_n) begin
      if (stalled) assume (pkt_valid && pkt == held);
      if (pkt_valid) begin
        assume (pkt.desc.ptype inside {PKT_STREAM, PKT_CONFIG, PKT_LBIST});
        assume (pkt.sop == !in_packet);
        assume (!pkt.empty);
        if (in_packet) assume (pkt.desc == packet_desc);
        if (pkt.sop) assume (!net_lbist_run);
        if (pkt.sop && pkt.desc.ptype == PKT_STREAM) assume (net_any_active);
        if (pkt.sop && pkt.desc.ptype != PKT_STREAM) assume (!net_partial);
        if (pkt.desc.ptype == PKT_LBIST) begin
          assume (pkt.desc.length >= LEN_W'(6) && pkt.desc.length <= LEN_W'(12));
          assume (pkt.desc.length == LEN_W'(6) || pkt.desc.length == LEN_W'(9) ||
                  pkt.desc.length == LEN_W'(12));
        end else begin
          assume (pkt.desc.length >= LEN_W'(1) && pkt.desc.length <= LEN_W'(8));
        end
        assume (pkt.eop == (LEN_W'(word) == pkt.desc.length - LEN_W'(1)));
      end
      if (abort_pattern) assume (!in_packet && !pkt_valid);

      // Leave free only what decides the run: the active flags, F and P of
      // a CONFIG, and the count, map and zero seeds of an LBIST, all small.
      // The root moves the other words without reading them.
      if (pkt_valid) begin
        assume (pkt.desc.src == SRC_PORT && pkt.desc.ack_req == 1'b0 && pkt.desc.seq == '0);
        if (pkt.desc.ptype == PKT_STREAM) assume (pkt.data == '0);
        if (pkt.desc.ptype == PKT_CONFIG) begin
          if (pkt.sop) assume ((pkt.data & ~32'h8000_0003) == '0);
          if (word == 4'd1) assume (pkt.data[31:4] == '0);
          if (word >= 4'd2 && word % 3 == 2) assume ((pkt.data & ~32'h0000_0101) == '0);
          if (word >= 4'd3 && word % 3 == 0) assume (pkt.data == '0);
          if (word >= 4'd4 && word % 3 == 1) assume (pkt.data == '0);
        end
        if (pkt.desc.ptype == PKT_LBIST) begin
          if (pkt.sop) assume ((pkt.data & ~32'h0000_0003) == '0);
          if (word == 4'd1) assume ((pkt.data & ~32'h0000_0007) == '0);
          if (word == 4'd2) assume (pkt.data == '0);
          if (word >= 4'd3) assume ((pkt.data & ~32'h0000_0001) == '0);
        end
      end

      // Fix the packets of the cover task to one CONFIG that activates node
      // 0 and one LBIST that names it, so that the solver only picks when
      // they come
      if (FIXED_INPUTS && pkt_valid) begin
        assume (pkt.desc.ptype != PKT_STREAM);
        if (pkt.desc.ptype == PKT_CONFIG)
          assume (pkt.desc.length == LEN_W'(5) && pkt.data == ((word == 4'd2) ? 32'h100 : '0));
        if (pkt.desc.ptype == PKT_LBIST)
          assume (pkt.desc.length == LEN_W'(6) &&
                  pkt.data == ((word == 4'd0 || word == 4'd1 || word == 4'd3) ? 32'd1 : '0));
      end
    end
  end

  // A run is launched once START or its abort marker has left the root
  cpn_net_lbist_t  out_word;
  cpn_net_marker_t out_marker;
  logic            launched;
  logic            reading_before;
  logic            busy_before;
  logic            refuse_before;
  logic            lbist_eop_before;
  logic            run_before;
  logic            done_before;

  assign out_word   = cpn_net_lbist_t'(bus_out.payload[$bits(cpn_net_lbist_t)-1:0]);
  assign out_marker = cpn_net_marker_t'(bus_out.payload[$bits(cpn_net_marker_t)-1:0]);

  // A pattern's abort marker can still leave ahead of the run's records, so
  // the run's START and abort marker are told apart at the root's sequencer
  logic start_leaving;
  logic abort_leaving;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_leaving <= 1'b0;
      abort_leaving <= 1'b0;
    end else begin
      start_leaving <= u_root.lbist_start_send;
      abort_leaving <= u_root.lbist_abort_send;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) launched <= 1'b0;
    else if (!net_lbist_run) launched <= 1'b0;
    else if (start_leaving || abort_leaving) launched <= 1'b1;
  end

  always_ff @(posedge clk) begin
    reading_before <= lbist_reading;
    busy_before <= busy_any;
    lbist_eop_before <= accept && pkt.eop && pkt.desc.ptype == PKT_LBIST;
    refuse_before <= lbist_refuse;
    run_before <= net_lbist_run;
    done_before <= done_valid;
  end

  always_comb begin
    if (started && rst_n) begin
      // No data word reaches the chain once the run has been launched
      if (launched) assert (bus_out.kind != NET_DATA);
      if (start_leaving) assert (bus_out.kind == NET_LBIST && out_word.op == LBIST_START);
      if (abort_leaving) assert (bus_out.kind == NET_MARKER && out_marker.pattern_abort);
      if (bus_out.kind == NET_DATA) assert (!u_root.lbist_launched);
      // START only when the merger read no results a cycle before
      if (bus_out.kind == NET_LBIST && out_word.op == LBIST_START) assert (!reading_before);
      // The run starts only from the last word of an LBIST not refused
      if (net_lbist_run && !run_before) assert (lbist_eop_before && !refuse_before);
      // The run is handed over only once launched and with every host idle
      if (done_valid) assert (net_lbist_run && launched);
      if (done_valid && !done_before) assert (!busy_before);
    end
  end

  // Lemmas that make the properties above inductive in a few steps. Each is
  // proved along with them.
  localparam int unsigned QUEUE_DEPTH = 4;
  // The root's queue code of a logic BIST word
  localparam logic [2:0] OP_LBIST = 3'd4;

  logic queue_no_start;

  always_comb begin
    cpn_net_lbist_t queued;
    queue_no_start = 1'b1;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      queued = cpn_net_lbist_t'(u_root.u_ops.entries[i].payload[$bits(cpn_net_lbist_t)-1:0]);
      if (2'(i - int'(u_root.u_ops.read_ptr)) < u_root.u_ops.used &&
          u_root.u_ops.entries[i].kind == OP_LBIST && queued.op == LBIST_START)
        queue_no_start = 1'b0;
    end
  end

  always_comb begin
    if (started && rst_n) begin
      // Queue bookkeeping, and no START among the queued words
      assert (2'(u_root.u_ops.write_ptr - u_root.u_ops.read_ptr) == 2'(u_root.u_ops.used));
      assert (queue_no_start);
      // The run's state lives inside the run
      if (u_root.lbist_launched || u_root.lbist_start_pending || u_root.lbist_abort_pending)
        assert (net_lbist_run);
      assert (!(u_root.lbist_start_pending && u_root.lbist_abort_pending));
      if (done_valid)
        assert (u_root.lbist_launched && !u_root.lbist_start_pending &&
                !u_root.lbist_abort_pending);
      // A launched run has an empty queue
      if (u_root.lbist_launched) assert (!u_root.op_valid);
      if (launched && net_lbist_run) assert (u_root.lbist_launched);
      if (u_root.lbist_launched) assert (launched || start_leaving || abort_leaving);
      // No packet, pattern, abort or settling during a run or an LBIST packet
      if (net_lbist_run) assert (!in_packet && !stalled);
      if (net_lbist_run || (in_packet && packet_desc.ptype == PKT_LBIST))
        assert (!net_partial && !u_root.abort_wait && u_root.settle == '0);
    end
  end

  // Show a run launched, handed over, and one replaced by its abort marker
  logic handed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) handed <= 1'b0;
    else if (done_valid && done_ready) handed <= 1'b1;
  end

  always_comb begin
    if (started && rst_n) begin
      cover (bus_out.kind == NET_LBIST && out_word.op == LBIST_START);
      cover (handed && !net_lbist_run);
      cover (bus_out.kind == NET_MARKER && out_marker.pattern_abort && net_lbist_run);
      cover (bus_out.kind == NET_LBIST && out_word.op == LBIST_CANCEL);
    end
  end

endmodule
