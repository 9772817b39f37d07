// FAIL_LOG records of two hosts through the response merger

module merger_order
  import cpn_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic      [1:0] write_valid,
    input logic            end_pattern,
    input cpn_dest_e       log_route,
    input logic            log_ready
);

  localparam int unsigned N = 2;
  localparam int unsigned DEPTH = 2;
  // Patterns logged. The bounded proof sees the whole FAIL_LOG of the first
  // pattern only, so later ones would add cost and no checked word.
  localparam int unsigned PATTERNS = 1;

  function automatic cpn_cfg_t merger_cfg();
    cpn_cfg_t cfg;
    cfg = CPN_CFG_DEFAULT;
    cfg.num_nodes = N;
    cfg.log_depth = DEPTH;
    return cfg;
  endfunction

  localparam cpn_cfg_t CFG = merger_cfg();

  cpn_net_bus_t                         tail_bus;
  logic           [     1:0][4:0]       host_count [N];
  cpn_log_req_t                         log_req    [N];
  logic           [WORD_W-1:0]          log_word   [N];
  logic           [PATTERN_W-1:0]       logs_done;
  logic                                 log_valid;
  cpn_resp_beat_t                       log;
  // No logic BIST job in this proof
  logic                                 lbist_done_ready;
  logic                                 lbist_read_ready;
  logic                                 lbist_reading;

  // Host side: the pattern being logged and the clear of its bank
  logic           [PATTERN_W-1:0]       pattern;
  logic                                 running;
  logic                                 clearing;
  logic                                 may_start;
  logic                                 marker;
  logic                                 logging;
  logic                                 bank;
  logic           [3:0]                 pending;
  logic           [3:0]                 taken      [2][N];

  assign bank = pattern[0];
  assign may_start = ((pattern < PATTERN_W'(2)) || (logs_done + PATTERN_W'(1) >= pattern)) &&
      !pending[pattern[1:0]] && pattern < PATTERN_W'(PATTERNS);
  assign marker = running && !clearing && end_pattern;
  assign logging = running && !clearing && !end_pattern;

  for (genvar h = 0; h < N; h++) begin : g_host
    cpn_host_log #(
        .CFG  (CFG),
        .INDEX(h)
    ) u_log (
        .clk            (clk),
        .rst_n          (rst_n),
        .clear_valid    (clearing),
        .clear_bank     (bank),
        .write_valid    (write_valid[h] && logging),
        .write_bank     (bank),
        .write_index    (SHIFT_W'(taken[bank][h])),
        .write_channel  (5'(h)),
        .write_xor      (MAX_CHANNELS'({bank, 1'(h)})),
        .write_compacted(1'b0),
        .read_req       (log_req[h]),
        .read_word      (log_word[h]),
        .count          (host_count[h])
    );
  end

  cpn_resp_merger #(
      .CFG(CFG)
  ) u_merger (
      .clk(clk),
      .rst_n(rst_n),
      .tail_bus(tail_bus),
      .host_count(host_count),
      .log_route(log_route),
      .log_req(log_req),
      .log_word(log_word),
      .logs_done(logs_done),
      .log_valid(log_valid),
      .log_ready(log_ready),
      .log(log),
      .lbist_done_valid(1'b0),
      .lbist_done_ready(lbist_done_ready),
      .lbist_done_map('0),
      .lbist_read_valid(1'b0),
      .lbist_read_ready(lbist_read_ready),
      .lbist_read_dest(DEST_PORT),
      .lbist_reading(lbist_reading)
  );

  // A pattern starts by clearing its bank, once the merger has read the
  // pattern two before it, takes failing shifts and ends with its marker
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pattern <= '0;
      running <= 1'b0;
      clearing <= 1'b0;
    end else if (!running) begin
      if (may_start) begin
        running <= 1'b1;
        clearing <= 1'b1;
      end
    end else if (clearing) begin
      clearing <= 1'b0;
    end else if (marker) begin
      running <= 1'b0;
      pattern <= pattern + PATTERN_W'(1);
    end
  end

  always_comb begin
    tail_bus = '0;
    if (marker) begin
      tail_bus.kind = NET_MARKER;
      tail_bus.payload = NET_PAYLOAD_W'(cpn_net_marker_t'{pattern_abort: 1'b0, pattern: pattern});
    end
  end

  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Shifts taken in each bank. The merger never looks into an entry, so each
  // entry carries its own place: its shift index is its rank in the host's
  // log, its channel the host and its vector the bank and host.
  logic [1:0] failed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < 2; b++) begin
        for (int h = 0; h < N; h++) taken[b][h] <= '0;
      end
    end else if (clearing) begin
      for (int h = 0; h < N; h++) taken[bank][h] <= '0;
    end else if (logging) begin
      for (int h = 0; h < N; h++) begin
        if (write_valid[h] && taken[bank][h] != 4'hF) taken[bank][h] <= taken[bank][h] + 1'b1;
      end
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_failed
    assign failed[b] = (taken[b][0] != '0) || (taken[b][1] != '0);
  end

  // Snapshot of each pattern's expected log at its marker, in four slots,
  // kept until its FAIL_LOG has left
  logic [3:0]           slot_taken  [4][N];
  logic [PATTERN_W-1:0] pending_pattern[4];
  logic [PATTERN_W-1:0] markers;
  logic                 pattern_out;
  logic [1:0]           out_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= '0;
      markers <= '0;
      for (int s = 0; s < 4; s++) pending_pattern[s] <= '0;
    end else begin
      if (pattern_out) pending[out_slot] <= 1'b0;
      if (marker) begin
        markers <= markers + PATTERN_W'(1);
        pending[pattern[1:0]] <= failed[bank];
        pending_pattern[pattern[1:0]] <= pattern;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (marker) begin
      for (int h = 0; h < N; h++) slot_taken[pattern[1:0]][h] <= taken[bank][h];
    end
  end

  // Read the output as a FAIL_LOG stream
  typedef enum logic [1:0] {
    READ_PATTERN,
    READ_HOST,
    READ_ENTRY,
    READ_VECTOR
  } read_state_e;

  read_state_e          read_state;
  logic [PATTERN_W-1:0] out_pattern;
  logic [1:0]           hosts_left;
  logic                 out_host;
  logic [1:0]           entries_left;
  logic                 entry;
  logic                 take;
  logic [1:0]           head_slot;
  logic [3:0]           host_taken;
  logic [1:0]           host_logged;
  logic [15:0]          host_unlogged;
  logic [N-1:0]         head_failing;
  logic [N-1:0]         out_failing;
  logic [LEN_W-1:0]     expected_length;
  logic                 earlier_pending;

  assign take = log_valid && log_ready;
  assign head_slot = log.data[1:0];
  assign out_slot = out_pattern[1:0];
  assign pattern_out = take && read_state == READ_VECTOR && log.eop;

  always_comb begin
    for (int h = 0; h < N; h++) begin
      head_failing[h] = slot_taken[head_slot][h] != '0;
      out_failing[h] = slot_taken[out_slot][h] != '0;
    end
    host_taken = slot_taken[out_slot][log.data[0]];
    host_logged = (host_taken >= 4'(DEPTH)) ? 2'(DEPTH) : host_taken[1:0];
    host_unlogged = 16'(host_taken) - 16'(host_logged);
    expected_length = LEN_W'(1);
    for (int h = 0; h < N; h++) begin
      if (head_failing[h]) begin
        expected_length += LEN_W'(1) + LEN_W'(2) *
            ((slot_taken[head_slot][h] >= 4'(DEPTH)) ? LEN_W'(DEPTH) :
             LEN_W'(slot_taken[head_slot][h]));
      end
    end
    earlier_pending = 1'b0;
    for (int s = 0; s < 4; s++) begin
      if (pending[s] && pending_pattern[s] < log.data[PATTERN_W-1:0]) earlier_pending = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_state <= READ_PATTERN;
      out_pattern <= '0;
      hosts_left <= '0;
      out_host <= 1'b0;
      entries_left <= '0;
      entry <= 1'b0;
    end else if (take) begin
      case (read_state)
        READ_PATTERN: begin
          out_pattern <= log.data[PATTERN_W-1:0];
          hosts_left <= 2'(head_failing[0]) + 2'(head_failing[1]);
          read_state <= READ_HOST;
        end
        READ_HOST: begin
          out_host <= log.data[0];
          entries_left <= host_logged;
          entry <= 1'b0;
          hosts_left <= hosts_left - 2'd1;
          read_state <= READ_ENTRY;
        end
        READ_ENTRY: read_state <= READ_VECTOR;
        default: begin
          entry <= 1'b1;
          entries_left <= entries_left - 2'd1;
          read_state <= READ_ENTRY;
          if (entries_left == 2'd1) read_state <= log.eop ? READ_PATTERN : READ_HOST;
        end
      endcase
    end
  end

  // Every record of every failing host leaves, whole, in host order and in
  // shift order, and the patterns leave in order with none skipped
  always_comb begin
    if (started && rst_n && take) begin
      assert (log.desc.ptype == PKT_FAIL_LOG);
      assert (log.desc.dest == DEST_PORT || log.desc.dest == DEST_MAILBOX);
      assert (log.sop == (read_state == READ_PATTERN));
      case (read_state)
        READ_PATTERN: begin
          // a failing pattern not yet sent, with no earlier one waiting, all
          // of its log in one packet at this size
          assert (log.data[31:17] == '0 && log.data[16]);
          assert (pending[head_slot] && pending_pattern[head_slot] == log.data[PATTERN_W-1:0]);
          assert (!earlier_pending);
          assert (log.desc.length == expected_length);
        end
        READ_HOST: begin
          assert (log.data[NODE_W-1:1] == '0 && log.data[7:6] == '0 && log.data[15:13] == '0);
          assert (host_taken != '0);
          // hosts ascend, the first failing one first
          if (hosts_left == 2'(N)) assert (log.data[0] == 1'b0);
          else if (hosts_left == 2'd1 && out_failing == 2'b11) assert (log.data[0] == 1'b1);
          else assert (log.data[0] == (out_failing[0] ? 1'b0 : 1'b1));
          assert (log.data[12:8] == 5'(host_logged));
          assert (log.data[31:16] == host_unlogged);
          assert (!log.eop);
        end
        READ_ENTRY: begin
          assert (log.data == {11'd0, 4'd0, out_host, 15'd0, entry});
          assert (!log.eop);
        end
        default: begin
          assert (log.data == 32'({out_pattern[0], out_host}));
          assert (log.eop == (entries_left == 2'd1 && hosts_left == '0));
        end
      endcase
    end
  end

  // Show a packet of two failing hosts, a full log with shifts not logged,
  // and the record of the second host
  always_comb begin
    if (started && rst_n) begin
      cover (take && log.sop && head_failing == 2'b11);
      cover (take && read_state == READ_HOST && log.data[31:16] != '0);
      cover (take && read_state == READ_HOST && hosts_left == 2'd1 && out_failing == 2'b11);
    end
  end

endmodule
