// Logic BIST command at the network root

module cpn_lbist_root
  import cpn_pkg::*;
#(
    parameter cpn_cfg_t CFG = CPN_CFG_DEFAULT
) (
    input  logic                               clk,
    input  logic                               rst_n,
    // LBIST beats as the root takes them
    input  logic                               take,
    // Only the length of the descriptor is read
    // verilator lint_off UNUSEDSIGNAL
    input  cpn_pkt_beat_t                      pkt,
    // verilator lint_on UNUSEDSIGNAL
    input  logic           [CFG.num_nodes-1:0] node_active,
    input  logic           [CFG.num_nodes-1:0] node_serial,
    input  logic                               abort_pattern,
    // Chain words for the root's queue, and the run command behind them
    output logic                               push,
    output cpn_net_lbist_t                     push_word,
    output logic                               start_pending,
    output cpn_net_lbist_t                     start_word,
    output logic                               abort_pending,
    output logic                               abort_take,
    input  logic                               start_sent,
    input  logic                               abort_sent,
    // Run state
    input  logic                               busy_any,
    output logic                               lbist_refuse,
    output logic                               net_lbist_run,
    output logic                               launched,
    output logic                               done_valid,
    input  logic                               done_ready,
    output logic           [    MAX_NODES-1:0] done_map
);

  localparam int unsigned N = CFG.num_nodes;
  localparam int unsigned GROUP = 8;
  localparam int unsigned GROUPS = MAX_NODES / GROUP;
  localparam int unsigned GROUP_COUNT_W = $clog2(GROUP + 1);
  localparam int unsigned COUNT_W = $clog2(MAX_NODES + 1);
  // Cycles from the last marker leaving the root until the busy tree shows
  // every armed host, with two cycles for the host to raise its flag
  localparam int unsigned WAIT_CYCLES = N + NET_BUSY_LATENCY + 2;
  localparam int unsigned WAIT_W = $clog2(WAIT_CYCLES + 1);

  typedef enum logic [1:0] {
    RECORD_SEED     = 2'd0,
    RECORD_MASK     = 2'd1,
    RECORD_EXPECTED = 2'd2
  } record_word_e;

  // Packet position
  logic         [           LEN_W-1:0] index;
  logic         [           LEN_W-1:0] words;
  record_word_e                        record_word;
  logic         [           LEN_W-1:0] length;
  logic         [LBIST_PATTERNS_W-1:0] patterns;
  logic         [          WORD_W-1:0] map_lo;
  logic                                in_records;

  // Record walk
  logic         [       MAX_NODES-1:0] walk;
  logic         [          NODE_W-1:0] record_node;
  logic                                record_named;
  logic         [          WORD_W-1:0] seed;

  // Checks
  logic         [       MAX_NODES-1:0] allowed;
  logic                                map_loaded;
  logic                                map_counted;
  logic         [   GROUP_COUNT_W-1:0] group_count     [GROUPS];
  logic                                nodes_bad;
  logic                                map_empty;
  logic         [         COUNT_W-1:0] hosts;
  logic         [           LEN_W-1:0] length_expected;
  logic                                word_bad;
  logic                                map_bad;

  // Run
  logic                                last_take;
  logic                                done_take;
  logic         [          WAIT_W-1:0] wait_left;

  // Locate the beat in the packet
  assign index = pkt.sop ? '0 : words;
  assign in_records = (index >= LEN_W'(3));
  assign last_take = take && pkt.eop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words <= '0;
      record_word <= RECORD_SEED;
    end else if (take) begin
      words <= index + LEN_W'(1);
      if (!in_records) record_word <= RECORD_SEED;
      else if (record_word == RECORD_EXPECTED) record_word <= RECORD_SEED;
      else record_word <= record_word_e'(record_word + 2'd1);
    end
  end

  // Keep the global record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      length   <= '0;
      patterns <= '0;
      map_lo   <= '0;
      done_map <= '0;
    end else if (take) begin
      if (index == LEN_W'(0)) begin
        length   <= pkt.desc.length;
        patterns <= pkt.data[LBIST_PATTERNS_W-1:0];
      end
      if (index == LEN_W'(1)) map_lo <= pkt.data;
      if (index == LEN_W'(2)) done_map <= {pkt.data, map_lo};
    end
  end

  // Give each record the next host of the map, in ascending order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk <= '0;
      record_node <= '0;
      record_named <= 1'b0;
      seed <= '0;
    end else if (take) begin
      if (index == LEN_W'(2)) walk <= {pkt.data, map_lo};
      if (in_records && record_word == RECORD_SEED) begin
        walk <= walk & (walk - MAX_NODES'(1));
        record_node <= cpn_first_set(walk);
        record_named <= (walk != '0);
        seed <= pkt.data;
      end
    end
  end

  // Check the map in two stages after its last word. A packet has at least
  // six words, so its last one is offered two cycles after the map at the
  // earliest and the refusal is ready by then. A host under a serial
  // instruction has no channel for the run.
  assign allowed = MAX_NODES'(node_active) & ~MAX_NODES'(node_serial);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_loaded  <= 1'b0;
      map_counted <= 1'b0;
      nodes_bad   <= 1'b0;
      map_empty   <= 1'b0;
      for (int g = 0; g < GROUPS; g++) group_count[g] <= '0;
    end else begin
      map_loaded  <= take && index == LEN_W'(2);
      map_counted <= map_loaded;
      if (map_loaded) begin
        nodes_bad <= (done_map & ~allowed) != '0;
        map_empty <= (done_map == '0);
        for (int g = 0; g < GROUPS; g++) begin
          group_count[g] <= GROUP_COUNT_W'($countones(done_map[g*GROUP+:GROUP]));
        end
      end
    end
  end

  always_comb begin
    hosts = '0;
    for (int g = 0; g < GROUPS; g++) hosts = hosts + COUNT_W'(group_count[g]);
    length_expected = LEN_W'(3) + LEN_W'(hosts) + (LEN_W'(hosts) << 1);
  end

  assign map_bad = map_counted && (nodes_bad || map_empty || length != length_expected);

  // Refuse a zero pattern count or seed at its word, and a bad map once counted
  assign word_bad = take && ((index == LEN_W'(0) && pkt.data[LBIST_PATTERNS_W-1:0] == '0) ||
                             (in_records && record_word == RECORD_SEED && pkt.data == '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) lbist_refuse <= 1'b0;
    else if (take && pkt.sop) lbist_refuse <= word_bad;
    else lbist_refuse <= lbist_refuse || word_bad || map_bad;
  end

  // Queue each record as two chain words, and CANCEL in place of the last
  // one of a refused packet. Records are dropped once the refusal is known.
  always_comb begin
    push = 1'b0;
    push_word = '0;
    push_word.node = record_node;
    if (take && in_records) begin
      if (pkt.eop && lbist_refuse) begin
        push = 1'b1;
        push_word.op = LBIST_CANCEL;
        push_word.node = '0;
      end else if (record_word == RECORD_MASK) begin
        push = record_named && !lbist_refuse;
        push_word.op = LBIST_SEED_MASK;
        push_word.word_lo = seed;
        push_word.word_hi = pkt.data;
      end else if (record_word == RECORD_EXPECTED) begin
        push = record_named && !lbist_refuse;
        push_word.op = LBIST_EXPECT;
        push_word.word_lo = pkt.data;
      end
    end
  end

  assign start_word = '{op: LBIST_START, node: '0, word_hi: '0, word_lo: WORD_W'(patterns)};

  // Take an abort only while the run has not been handed to the merger
  assign abort_take = abort_pattern && net_lbist_run && !done_valid;
  assign done_take  = done_valid && done_ready;

  // Run from the last word of an accepted packet until the merger takes it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      net_lbist_run <= 1'b0;
      start_pending <= 1'b0;
      abort_pending <= 1'b0;
      launched <= 1'b0;
      wait_left <= '0;
      done_valid <= 1'b0;
    end else begin
      if (last_take && !lbist_refuse) net_lbist_run <= 1'b1;
      else if (done_take) net_lbist_run <= 1'b0;

      if (last_take && !lbist_refuse) start_pending <= 1'b1;
      else if (start_sent || abort_take) start_pending <= 1'b0;

      if (abort_take) abort_pending <= 1'b1;
      else if (abort_sent) abort_pending <= 1'b0;

      if (start_sent || abort_sent) launched <= 1'b1;
      else if (done_take) launched <= 1'b0;

      if (start_sent || abort_sent) wait_left <= WAIT_W'(WAIT_CYCLES);
      else if (wait_left != '0) wait_left <= wait_left - WAIT_W'(1);

      if (done_take) done_valid <= 1'b0;
      else if (net_lbist_run && launched && !start_pending && !abort_pending && !abort_take &&
               !start_sent && !abort_sent && wait_left == '0 && !busy_any)
        done_valid <= 1'b1;
    end
  end

  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk) disable iff (!rst_n)
      last_take |-> record_word == RECORD_EXPECTED && index >= LEN_W'(5))
  else $error("cpn_lbist_root: packet ends inside a record");
  assert property (@(posedge clk) disable iff (!rst_n) last_take |-> !map_loaded && !map_counted)
  else $error("cpn_lbist_root: last word taken before the map was checked");
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !net_lbist_run)
  else $error("cpn_lbist_root: LBIST taken while a run is in progress");
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      net_lbist_run
  ) |-> $past(
      last_take && !lbist_refuse
  ))
  else $error("cpn_lbist_root: run without an accepted LBIST");
  assert property (@(posedge clk) disable iff (!rst_n) !(start_sent && abort_sent))
  else $error("cpn_lbist_root: START and abort marker in one cycle");
  assert property (@(posedge clk) disable iff (!rst_n) start_sent |-> start_pending)
  else $error("cpn_lbist_root: START without a run");
  assert property (@(posedge clk) disable iff (!rst_n) abort_sent |-> abort_pending)
  else $error("cpn_lbist_root: run abort marker without an abort");
  assert property (@(posedge clk) disable iff (!rst_n) !(start_pending && abort_pending))
  else $error("cpn_lbist_root: START still pending after an abort");
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> net_lbist_run && !busy_any)
  else $error("cpn_lbist_root: run handed over with a host busy");
  assert property (@(posedge clk) disable iff (!rst_n)
      last_take && !lbist_refuse |-> (done_map & MAX_NODES'(node_serial)) == '0)
  else $error("cpn_lbist_root: run accepted for a host under a serial instruction");
  assert property (@(posedge clk) disable iff (!rst_n) done_valid && !done_ready |=> done_valid)
  else $error("cpn_lbist_root: run handover dropped while stalled");
  // verilator lint_on SYNCASYNCNET

endmodule
