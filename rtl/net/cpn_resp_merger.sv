// Scan failure log and logic BIST result merger

module cpn_resp_merger
  import cpn_pkg::*;
#(
    parameter cpn_cfg_t CFG = CPN_CFG_DEFAULT
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  cpn_net_bus_t                        tail_bus,
    input  logic           [          1:0][4:0] host_count      [CFG.num_nodes],
    input  cpn_dest_e                           log_route,
    output cpn_log_req_t                        log_req         [CFG.num_nodes],
    input  logic           [   WORD_W-1:0]      log_word        [CFG.num_nodes],
    output logic           [PATTERN_W-1:0]      logs_done,
    output logic                                log_valid,
    input  logic                                log_ready,
    output cpn_resp_beat_t                      log,
    input  logic                                lbist_done_valid,
    output logic                                lbist_done_ready,
    input  logic           [MAX_NODES-1:0]      lbist_done_map,
    input  logic                                lbist_read_valid,
    output logic                                lbist_read_ready,
    input  cpn_dest_e                           lbist_read_dest,
    output logic                                lbist_reading
);

  localparam int unsigned N = CFG.num_nodes;
  localparam int unsigned FANOUT = 8;
  localparam int unsigned GROUPS = (N + FANOUT - 1) / FANOUT;
  // Request, fan-out, host register and three tree levels
  localparam int unsigned READ_LATENCY = 6;
  localparam int unsigned OUT_DEPTH = 16;
  localparam int unsigned DESC_DEPTH = 8;
  localparam logic [LEN_W-1:0] PORT_LIMIT = LEN_W'(MAX_PAYLOAD_WORDS);
  localparam logic [LEN_W-1:0] MAILBOX_LIMIT = LEN_W'(192);

  typedef struct packed {
    logic             last;
    logic [LEN_W-1:0] length;
  } desc_t;

  typedef struct packed {
    logic              valid;
    logic              read;
    logic              lbist;
    cpn_dest_e         dest;
    logic              sop;
    logic              eop;
    logic [LEN_W-1:0]  length;
    logic [WORD_W-1:0] data;
  } slot_t;

  typedef enum logic [1:0] {
    PAT_IDLE  = 2'd0,
    PAT_LOAD  = 2'd1,
    PAT_START = 2'd2,
    PAT_RUN   = 2'd3
  } pattern_state_e;

  typedef enum logic [1:0] {
    EMIT_DESC   = 2'd0,
    EMIT_HEADER = 2'd1,
    EMIT_ITEMS  = 2'd2
  } emit_state_e;

  typedef enum logic [2:0] {
    JOB_IDLE   = 3'd0,
    JOB_COUNT  = 3'd1,
    JOB_SIZE   = 3'd2,
    JOB_HEADER = 3'd3,
    JOB_ITEMS  = 3'd4
  } job_state_e;

  localparam int unsigned GROUP = 8;
  localparam int unsigned MAP_GROUPS = MAX_NODES / GROUP;
  localparam int unsigned GROUP_COUNT_W = $clog2(GROUP + 1);
  localparam int unsigned ENTRIES_W = 7;

  // Word 0 of an LBIST_RESULT
  typedef struct packed {
    logic [14:0]          reserved_hi;
    logic                 resend;
    logic [8:0]           reserved_lo;
    logic [ENTRIES_W-1:0] entries;
  } lbist_head_t;

  // Marker delay and pending patterns
  cpn_net_marker_t                       tail_marker;
  logic                                  capture_marker;
  logic            [NET_LOG_LATENCY-1:0] delay_valid;
  logic            [      PATTERN_W-1:0] delay_pattern  [NET_LOG_LATENCY];
  logic                                  pend_valid;
  logic                                  pend_ready;
  logic            [      PATTERN_W-1:0] pend_pattern;

  // Pattern state
  pattern_state_e                        pattern_state;
  logic            [      PATTERN_W-1:0] pattern;
  cpn_dest_e                             route;
  logic            [          LEN_W-1:0] limit;
  logic            [                4:0] counts         [      MAX_NODES];
  logic            [      MAX_NODES-1:0] failing;
  logic                                  pattern_done;

  // Size walker
  logic            [      MAX_NODES-1:0] size_vector;
  logic                                  size_step;
  logic            [         NODE_W-1:0] size_host;
  logic                                  s1_valid;
  logic                                  s1_final;
  logic            [         NODE_W-1:0] s1_host;
  logic                                  s2_valid;
  logic                                  s2_final;
  logic            [          LEN_W-1:0] s2_record;
  logic            [          LEN_W-1:0] accumulated;
  logic                                  final_pending;
  logic                                  desc_push;
  desc_t                                 desc_in;
  logic                                  desc_in_ready;
  logic                                  desc_valid;
  logic                                  desc_pop;
  desc_t                                 desc;
  logic            [                3:0] desc_count;

  // Emit walker
  emit_state_e                           emit_state;
  logic            [      MAX_NODES-1:0] emit_vector;
  logic                                  p1_valid;
  logic            [         NODE_W-1:0] p1_host;
  logic                                  p2_valid;
  logic            [         NODE_W-1:0] p2_host;
  logic            [     LOG_ITEM_W-1:0] p2_last_item;
  logic                                  p2_take;
  logic                                  host_active;
  logic            [         NODE_W-1:0] host;
  logic            [     LOG_ITEM_W-1:0] item;
  logic            [     LOG_ITEM_W-1:0] last_item;
  logic            [          LEN_W-1:0] packet_length;
  logic                                  packet_last;
  logic            [          LEN_W-1:0] words_left;
  logic                                  can_issue;
  logic                                  fail_issue;
  slot_t                                 fail_slot;
  cpn_log_req_t                          fail_req;

  // Logic BIST result jobs
  job_state_e                            job_state;
  logic                                  job_boundary;
  logic                                  patterns_idle;
  logic                                  job_run_take;
  logic                                  job_read_take;
  logic            [      MAX_NODES-1:0] kept_map;
  logic            [      MAX_NODES-1:0] job_vector;
  cpn_dest_e                             job_dest;
  logic                                  job_resend;
  logic            [  GROUP_COUNT_W-1:0] job_group      [     MAP_GROUPS];
  logic            [      ENTRIES_W-1:0] job_entries;
  logic            [         NODE_W-1:0] job_host;
  logic                                  job_second;
  logic            [        ENTRIES_W:0] job_left;
  logic                                  job_issue;
  slot_t                                 job_slot;
  cpn_log_req_t                          job_req;
  logic                                  lbist_in_pipe;

  // Shared read pipeline
  logic                                  issue;
  slot_t                                 issue_slot;
  cpn_log_req_t                          issue_req;

  // Read pipeline
  cpn_log_req_t                          req_q;
  cpn_log_req_t                          req_fanout     [         GROUPS];
  slot_t                                 pipe           [   READ_LATENCY];
  logic            [                3:0] in_flight;
  logic            [         WORD_W-1:0] tree_1         [             16];
  logic            [         WORD_W-1:0] tree_2         [              4];
  logic            [         WORD_W-1:0] tree_3;
  cpn_resp_beat_t                        out_in;
  logic                                  out_push;
  logic                                  out_in_ready;
  logic            [                4:0] out_count;

  // Delay each capture marker by the logging latency; abort markers are ignored
  assign tail_marker = cpn_net_marker_t'(tail_bus.payload[$bits(cpn_net_marker_t)-1:0]);
  assign capture_marker = (tail_bus.kind == NET_MARKER) && !tail_marker.pattern_abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) delay_valid <= '0;
    else delay_valid <= {delay_valid[NET_LOG_LATENCY-2:0], capture_marker};
  end

  always_ff @(posedge clk) begin
    delay_pattern[0] <= tail_marker.pattern;
    for (int i = 1; i < NET_LOG_LATENCY; i++) delay_pattern[i] <= delay_pattern[i-1];
  end

  // Hold one pattern for the merger. The root starts a pattern only once the
  // logs of the pattern two before are read, so a marker waits only while the
  // merger reads the pattern before it, and the next marker comes out of the
  // delay line long after the merger has taken this one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pend_valid <= 1'b0;
    else if (delay_valid[NET_LOG_LATENCY-1]) pend_valid <= 1'b1;
    else if (pend_ready) pend_valid <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (delay_valid[NET_LOG_LATENCY-1]) pend_pattern <= delay_pattern[NET_LOG_LATENCY-1];
  end

  // Take one pattern at a time
  assign pend_ready = (pattern_state == PAT_IDLE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pattern_state <= PAT_IDLE;
      pattern <= '0;
      route <= DEST_PORT;
      limit <= PORT_LIMIT;
      logs_done <= '0;
    end else begin
      case (pattern_state)
        PAT_IDLE: begin
          if (pend_valid) begin
            pattern <= pend_pattern;
            route <= log_route;
            limit <= (log_route == DEST_MAILBOX) ? MAILBOX_LIMIT : PORT_LIMIT;
            pattern_state <= PAT_LOAD;
          end
        end
        PAT_LOAD: pattern_state <= PAT_START;
        PAT_START: begin
          if (failing == '0) begin
            logs_done <= logs_done + PATTERN_W'(1);
            pattern_state <= PAT_IDLE;
          end else begin
            pattern_state <= PAT_RUN;
          end
        end
        default: begin
          if (pattern_done) begin
            logs_done <= logs_done + PATTERN_W'(1);
            pattern_state <= PAT_IDLE;
          end
        end
      endcase
    end
  end

  // Snapshot the entry counts of the pattern's bank
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int h = 0; h < MAX_NODES; h++) counts[h] <= '0;
    end else if (pattern_state == PAT_LOAD) begin
      for (int h = 0; h < MAX_NODES; h++) begin
        counts[h] <= (h < N) ? host_count[h][pattern[0]] : '0;
      end
    end
  end

  for (genvar h = 0; h < MAX_NODES; h++) begin : g_failing
    assign failing[h] = (counts[h] != '0);
  end

  // Walk failing hosts and cut the log into packets
  assign size_step = (pattern_state == PAT_RUN) && (size_vector != '0) && (desc_count <= 4'd3);
  assign size_host = cpn_first_set(size_vector);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      size_vector <= '0;
      s1_valid <= 1'b0;
      s1_final <= 1'b0;
      s1_host <= '0;
      s2_valid <= 1'b0;
      s2_final <= 1'b0;
      s2_record <= '0;
    end else begin
      if (pattern_state == PAT_START) size_vector <= failing;
      else if (size_step) size_vector[size_host] <= 1'b0;
      s1_valid  <= size_step;
      s1_host   <= size_host;
      s1_final  <= size_step && ((size_vector & ~(MAX_NODES'(1) << size_host)) == '0);
      s2_valid  <= s1_valid;
      s2_final  <= s1_final;
      s2_record <= LEN_W'({counts[s1_host], 1'b1});
    end
  end

  always_comb begin
    desc_push = 1'b0;
    desc_in   = '0;
    if (final_pending) begin
      desc_push = 1'b1;
      desc_in   = '{last: 1'b1, length: accumulated};
    end else if (s2_valid && accumulated + s2_record > limit) begin
      desc_push = 1'b1;
      desc_in   = '{last: 1'b0, length: accumulated};
    end else if (s2_valid && s2_final) begin
      desc_push = 1'b1;
      desc_in   = '{last: 1'b1, length: accumulated + s2_record};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accumulated   <= LEN_W'(1);
      final_pending <= 1'b0;
    end else if (pattern_state == PAT_START) begin
      accumulated   <= LEN_W'(1);
      final_pending <= 1'b0;
    end else begin
      final_pending <= 1'b0;
      if (s2_valid && accumulated + s2_record > limit) begin
        accumulated   <= LEN_W'(1) + s2_record;
        final_pending <= s2_final;
      end else if (s2_valid) begin
        accumulated <= accumulated + s2_record;
      end
    end
  end

  cpn_fifo #(
      .T    (desc_t),
      .DEPTH(DESC_DEPTH)
  ) u_desc (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (desc_push),
      .in_ready (desc_in_ready),
      .in_data  (desc_in),
      .out_valid(desc_valid),
      .out_ready(desc_pop),
      .out_data (desc),
      .count    (desc_count)
  );

  // Prefetch the next failing host and its entry count
  assign p2_take = (emit_state == EMIT_ITEMS) && !host_active && p2_valid && (words_left != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emit_vector <= '0;
      p1_valid <= 1'b0;
      p1_host <= '0;
      p2_valid <= 1'b0;
      p2_host <= '0;
      p2_last_item <= '0;
    end else if (pattern_state == PAT_START) begin
      emit_vector <= failing;
      p1_valid <= 1'b0;
      p2_valid <= 1'b0;
    end else begin
      if (!p1_valid || !p2_valid || p2_take) begin
        p1_valid <= (emit_vector != '0);
        p1_host  <= cpn_first_set(emit_vector);
        if (emit_vector != '0) emit_vector[cpn_first_set(emit_vector)] <= 1'b0;
      end
      if (!p2_valid || p2_take) begin
        p2_valid <= p1_valid;
        p2_host <= p1_host;
        p2_last_item <= LOG_ITEM_W'({counts[p1_host], 1'b0});
      end
    end
  end

  // Issue header words and host reads in packet order
  assign can_issue = (32'(out_count) + 32'(in_flight)) < (OUT_DEPTH - 1);
  // A result job holds the emitter between packets until its reads are issued
  assign desc_pop = (emit_state == EMIT_DESC) && desc_valid && (job_state == JOB_IDLE) &&
      !job_run_take && !job_read_take;

  always_comb begin
    fail_issue = 1'b0;
    fail_slot = '0;
    fail_req = '0;
    fail_slot.length = packet_length;
    fail_slot.dest = route;
    case (emit_state)
      EMIT_HEADER: begin
        fail_issue = can_issue;
        fail_slot.valid = 1'b1;
        fail_slot.sop = 1'b1;
        fail_slot.data = {15'd0, packet_last, pattern};
      end
      EMIT_ITEMS: begin
        fail_issue = can_issue && host_active;
        fail_slot.valid = 1'b1;
        fail_slot.read = 1'b1;
        fail_slot.eop = (words_left == LEN_W'(1));
        fail_req = '{valid: 1'b1, host: host, bank: pattern[0], item: item};
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emit_state <= EMIT_DESC;
      packet_length <= '0;
      packet_last <= 1'b0;
      words_left <= '0;
      host_active <= 1'b0;
      host <= '0;
      item <= '0;
      last_item <= '0;
      pattern_done <= 1'b0;
    end else begin
      pattern_done <= 1'b0;
      case (emit_state)
        EMIT_DESC: begin
          if (desc_pop) begin
            packet_length <= desc.length;
            packet_last <= desc.last;
            words_left <= desc.length;
            emit_state <= EMIT_HEADER;
          end
        end
        EMIT_HEADER: begin
          if (fail_issue) begin
            words_left <= words_left - LEN_W'(1);
            emit_state <= EMIT_ITEMS;
          end
        end
        default: begin
          if (p2_take) begin
            host_active <= 1'b1;
            host <= p2_host;
            item <= '0;
            last_item <= p2_last_item;
          end else if (fail_issue) begin
            words_left <= words_left - LEN_W'(1);
            item <= item + LOG_ITEM_W'(1);
            if (item == last_item) host_active <= 1'b0;
            if (words_left == LEN_W'(1)) begin
              emit_state   <= EMIT_DESC;
              pattern_done <= packet_last;
            end
          end
        end
      endcase
    end
  end

  // Take a run's result once every FAIL_LOG ahead of it has been issued, and
  // a result read at any packet boundary
  assign job_boundary = (emit_state == EMIT_DESC) && (job_state == JOB_IDLE);
  assign patterns_idle = (pattern_state == PAT_IDLE) && !pend_valid && (delay_valid == '0) &&
      !desc_valid;
  assign lbist_done_ready = job_boundary && patterns_idle;
  assign lbist_read_ready = job_boundary && !lbist_done_valid;
  assign job_run_take = lbist_done_valid && lbist_done_ready;
  assign job_read_take = lbist_read_valid && lbist_read_ready;

  // Count the hosts of the map, then walk it with two reads per host
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_state  <= JOB_IDLE;
      kept_map   <= '0;
      job_vector <= '0;
      job_dest   <= DEST_PORT;
      job_resend <= 1'b0;
      for (int g = 0; g < MAP_GROUPS; g++) job_group[g] <= '0;
      job_entries <= '0;
      job_host <= '0;
      job_second <= 1'b0;
      job_left <= '0;
    end else begin
      case (job_state)
        JOB_IDLE: begin
          if (job_run_take) begin
            kept_map   <= lbist_done_map;
            job_vector <= lbist_done_map;
            job_dest   <= log_route;
            job_resend <= 1'b0;
            job_state  <= JOB_COUNT;
          end else if (job_read_take) begin
            job_vector <= kept_map;
            job_dest   <= lbist_read_dest;
            job_resend <= 1'b1;
            job_state  <= JOB_COUNT;
          end
        end
        JOB_COUNT: begin
          for (int g = 0; g < MAP_GROUPS; g++) begin
            job_group[g] <= GROUP_COUNT_W'($countones(job_vector[g*GROUP+:GROUP]));
          end
          job_state <= JOB_SIZE;
        end
        JOB_SIZE: begin
          logic [ENTRIES_W-1:0] total;
          total = '0;
          for (int g = 0; g < MAP_GROUPS; g++) total = total + ENTRIES_W'(job_group[g]);
          job_entries <= total;
          job_state   <= JOB_HEADER;
        end
        JOB_HEADER: begin
          if (job_issue) begin
            job_host   <= cpn_first_set(job_vector);
            job_vector <= job_vector & (job_vector - MAX_NODES'(1));
            job_second <= 1'b0;
            job_left   <= {job_entries, 1'b0};
            job_state  <= (job_entries == '0) ? JOB_IDLE : JOB_ITEMS;
          end
        end
        default: begin
          if (job_issue) begin
            job_second <= !job_second;
            job_left   <= job_left - (ENTRIES_W + 1)'(1);
            if (job_second) begin
              job_host   <= cpn_first_set(job_vector);
              job_vector <= job_vector & (job_vector - MAX_NODES'(1));
            end
            if (job_left == (ENTRIES_W + 1)'(1)) job_state <= JOB_IDLE;
          end
        end
      endcase
    end
  end

  always_comb begin
    job_issue = 1'b0;
    job_slot = '0;
    job_req = '0;
    job_slot.lbist = 1'b1;
    job_slot.dest = job_dest;
    job_slot.length = LEN_W'({job_entries, 1'b1});
    case (job_state)
      JOB_HEADER: begin
        job_issue = can_issue;
        job_slot.valid = 1'b1;
        job_slot.sop = 1'b1;
        job_slot.eop = (job_entries == '0);
        job_slot.data = lbist_head_t'{
            reserved_hi: '0,
            resend: job_resend,
            reserved_lo: '0,
            entries: job_entries
        };
      end
      JOB_ITEMS: begin
        job_issue = can_issue;
        job_slot.valid = 1'b1;
        job_slot.read = 1'b1;
        job_slot.eop = (job_left == (ENTRIES_W + 1)'(1));
        job_req = '{
            valid: 1'b1,
            host: job_host,
            bank: 1'b0,
            item: job_second ? LOG_ITEM_LBIST_SIGNATURE : LOG_ITEM_LBIST_STATUS
        };
      end
      default: ;
    endcase
  end

  // Merge both issuers, which never run together
  assign issue = fail_issue || job_issue;
  assign issue_slot = job_issue ? job_slot : fail_slot;
  assign issue_req = job_issue ? job_req : fail_req;

  // Hold START at the root until the last result read has passed the hosts
  always_comb begin
    lbist_in_pipe = 1'b0;
    for (int i = 0; i < READ_LATENCY; i++) begin
      if (pipe[i].valid && pipe[i].lbist) lbist_in_pipe = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) lbist_reading <= 1'b0;
    else lbist_reading <= (job_state != JOB_IDLE) || job_run_take || job_read_take || lbist_in_pipe;
  end

  // Register the request and fan it out to groups of hosts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q <= '0;
      for (int g = 0; g < GROUPS; g++) req_fanout[g] <= '0;
    end else begin
      req_q <= issue ? issue_req : '0;
      for (int g = 0; g < GROUPS; g++) req_fanout[g] <= req_q;
    end
  end

  for (genvar h = 0; h < N; h++) begin : g_request
    assign log_req[h] = req_fanout[h/FANOUT];
  end

  // Gather host words through three registered OR levels
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < 16; i++) tree_1[i] <= '0;
      for (int i = 0; i < 4; i++) tree_2[i] <= '0;
      tree_3 <= '0;
    end else begin
      for (int i = 0; i < 16; i++) begin
        logic [WORD_W-1:0] merged;
        merged = '0;
        for (int j = 0; j < 4; j++) begin
          if (i * 4 + j < N) merged = merged | log_word[i*4+j];
        end
        tree_1[i] <= merged;
      end
      for (int i = 0; i < 4; i++)
      tree_2[i] <= tree_1[4*i] | tree_1[4*i+1] | tree_1[4*i+2] | tree_1[4*i+3];
      tree_3 <= tree_2[0] | tree_2[1] | tree_2[2] | tree_2[3];
    end
  end

  // Carry header words alongside the reads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < READ_LATENCY; i++) pipe[i] <= '0;
      in_flight <= '0;
    end else begin
      pipe[0] <= issue ? issue_slot : '0;
      for (int i = 1; i < READ_LATENCY; i++) pipe[i] <= pipe[i-1];
      in_flight <= in_flight + 4'(issue) - 4'(pipe[READ_LATENCY-1].valid);
    end
  end

  assign out_push = pipe[READ_LATENCY-1].valid;

  always_comb begin
    out_in.desc.ptype = pipe[READ_LATENCY-1].lbist ? PKT_LBIST_RESULT : PKT_FAIL_LOG;
    out_in.desc.dest = pipe[READ_LATENCY-1].dest;
    out_in.desc.length = pipe[READ_LATENCY-1].length;
    out_in.sop = pipe[READ_LATENCY-1].sop;
    out_in.eop = pipe[READ_LATENCY-1].eop;
    out_in.data = pipe[READ_LATENCY-1].read ? tree_3 : pipe[READ_LATENCY-1].data;
  end

  cpn_fifo #(
      .T    (cpn_resp_beat_t),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (out_push),
      .in_ready (out_in_ready),
      .in_data  (out_in),
      .out_valid(log_valid),
      .out_ready(log_ready),
      .out_data (log),
      .count    (out_count)
  );

  assert property (@(posedge clk) disable iff (!rst_n)
      delay_valid[NET_LOG_LATENCY-1] |-> !pend_valid || pend_ready)
  else $error("cpn_resp_merger: a second pattern waits, the root let it through too early");
  assert property (@(posedge clk) disable iff (!rst_n) desc_push |-> desc_in_ready)
  else $error("cpn_resp_merger: packet descriptor queue overrun");
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_in_ready)
  else $error("cpn_resp_merger: output queue overrun");
  assert property (@(posedge clk) disable iff (!rst_n) log_valid && !log_ready |=> log_valid && $stable(
      log
  ))
  else $error("cpn_resp_merger: log beat changed while stalled");
  assert property (@(posedge clk) disable iff (!rst_n)
      fail_issue && emit_state == EMIT_ITEMS && words_left == LEN_W'(1) |-> item == last_item)
  else $error("cpn_resp_merger: packet ended inside a host record");
  assert property (@(posedge clk) disable iff (!rst_n) desc_push |-> desc_in.length <= limit)
  else $error("cpn_resp_merger: packet over its length limit");

  assert property (@(posedge clk) disable iff (!rst_n) !(fail_issue && job_issue))
  else $error("cpn_resp_merger: FAIL_LOG and LBIST_RESULT issued together");
  assert property (@(posedge clk) disable iff (!rst_n) job_state != JOB_IDLE |-> emit_state == EMIT_DESC)
  else $error("cpn_resp_merger: FAIL_LOG packet started inside an LBIST_RESULT");
  assert property (@(posedge clk) disable iff (!rst_n) job_run_take |-> patterns_idle)
  else $error("cpn_resp_merger: run result taken ahead of a FAIL_LOG");
  assert property (@(posedge clk) disable iff (!rst_n) !(job_run_take && job_read_take))
  else $error("cpn_resp_merger: run result and result read taken together");
  assert property (@(posedge clk) disable iff (!rst_n)
      job_state == JOB_HEADER |-> job_entries == ENTRIES_W'($countones(
      job_vector
  )))
  else $error("cpn_resp_merger: LBIST_RESULT entry count differs from its map");
  assert property (@(posedge clk) disable iff (!rst_n)
      job_issue && job_state == JOB_ITEMS && job_second |-> job_host == $past(
      job_host
  ))
  else $error("cpn_resp_merger: LBIST_RESULT entry split between hosts");
  assert property (@(posedge clk) disable iff (!rst_n) lbist_read_valid && !lbist_read_ready
      |=> lbist_read_valid)
  else $error("cpn_resp_merger: result read dropped while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) lbist_done_valid && !lbist_done_ready
      |=> lbist_done_valid)
  else $error("cpn_resp_merger: run result dropped while stalled");

endmodule
