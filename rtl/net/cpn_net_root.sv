// Scan network root

module cpn_net_root
  import cpn_pkg::*;
#(
    parameter cpn_cfg_t CFG = CPN_CFG_DEFAULT
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          pkt_valid,
    output logic                          pkt_ready,
    // Source, sequence and length are the dispatcher's concern
    // verilator lint_off UNUSEDSIGNAL
    input  cpn_pkt_beat_t                 pkt,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                          abort_pattern,
    input  logic          [PATTERN_W-1:0] logs_done,
    output cpn_net_bus_t                  bus_out,
    output logic                          net_partial,
    output logic                          net_any_active,
    output logic                          net_drained,
    input  logic                          busy_any,
    input  logic                          lbist_reading,
    output logic                          net_lbist_run,
    output logic                          lbist_refuse,
    output logic                          config_refuse,
    output logic                          done_valid,
    input  logic                          done_ready,
    output logic          [MAX_NODES-1:0] done_map
);

  localparam int unsigned N = CFG.num_nodes;
  localparam int unsigned B = CFG.bus_width;
  localparam int unsigned SUBWORDS = WORD_W / B;
  localparam int unsigned SUB_W = (SUBWORDS > 1) ? $clog2(SUBWORDS) : 1;
  localparam int unsigned GROUPS = (N + 7) / 8;
  localparam int unsigned PATTERN_WORDS_W = 25;
  localparam int unsigned PRODUCT_W = 30;
  localparam int unsigned FRAME_LOW_W = 5;
  localparam int unsigned FRAME_MID_W = 4;
  localparam int unsigned FRAME_HIGH_LSB = FRAME_LOW_W + FRAME_MID_W;
  localparam int unsigned FRAMES_W = SHIFT_W + 1;
  localparam int unsigned LOW_PRODUCT_W = FRAMES_W + FRAME_LOW_W;
  localparam int unsigned MID_PRODUCT_W = FRAMES_W + FRAME_MID_W;
  localparam int unsigned HIGH_PRODUCT_W = FRAMES_W + FRAME_W - FRAME_HIGH_LSB;
  localparam int unsigned CAPTURE_MAX = 16;
  localparam int unsigned DRAIN_CYCLES = N + NET_LOG_LATENCY + 2;
  localparam int unsigned DRAIN_W = $clog2(DRAIN_CYCLES + 1);
  localparam logic [1:0] SETTLE_CYCLES = 2'd3;
  localparam int unsigned GAP_W = $clog2(CAPTURE_MAX + CAPTURE_MARGIN + N);
  localparam logic [GAP_W-1:0] TEST_GAP = GAP_W'(N - 1);

  typedef enum logic [2:0] {
    OP_DATA   = 3'd0,
    OP_RECORD = 3'd1,
    OP_END    = 3'd2,
    OP_ABORT  = 3'd3,
    OP_LBIST  = 3'd4
  } op_kind_e;

  typedef struct packed {
    op_kind_e                 kind;
    logic [NET_PAYLOAD_W-1:0] payload;
  } op_t;

  // Pattern geometry in force at the output. With test_gap set the gap after
  // a capture marker grows by N - 1 for the delayed windows of wrapped hosts.
  typedef struct packed {
    logic               test_gap;
    logic [FRAME_W-1:0] frame_bits;
    logic [FRAME_W-1:0] frame_less_bus;
    logic [SHIFT_W-1:0] frames_minus1;
    logic [4:0]         gap;
  } geometry_t;

  typedef struct packed {
    logic      cancel;
    logic      wir_change;
    logic      clear_others;
    geometry_t geometry;
  } end_op_t;

  // Per-node table ahead of the chain, as the nodes will hold it
  typedef struct packed {
    logic [N-1:0][WIR_W-1:0] instruction;
    logic                    any_active;
    logic [N-1:0]            active;
    logic [N-1:0][3:0]       capture_minus1;
  } node_table_t;

  localparam geometry_t GEOMETRY_RESET = '{
      test_gap: 1'b0,
      frame_bits: FRAME_W'(B),
      frame_less_bus: '0,
      frames_minus1: '0,
      gap: 5'(CAPTURE_MARGIN)
  };

  // Ingest
  logic                                  out_of_reset;
  logic                                  accept;
  logic                                  data_beat;
  logic                                  stream_beat;
  logic                                  config_beat;
  logic                                  config_eop;
  logic            [          LEN_W-1:0] config_words;
  logic            [          LEN_W-1:0] config_total;
  logic            [                1:0] record_phase;
  // verilator lint_off UNUSEDSIGNAL
  // Reserved bits of the record words are ignored
  logic            [         WORD_W-1:0] record_word0;
  logic            [         WORD_W-1:0] record_word1;
  // verilator lint_on UNUSEDSIGNAL
  logic                                  record_done;
  logic                                  record_check;
  logic                                  record_bad;
  logic            [          WIR_W-1:0] record_opcode;
  logic                                  opcode_unlisted;
  logic                                  test_short;
  logic                                  serial_wide;
  logic                                  refuse_held;
  logic                                  config_take;
  logic                                  config_accept;
  cpn_net_config_t                       record;
  logic            [        SHIFT_W-1:0] pend_frames_minus1;
  logic            [        FRAME_W-1:0] pend_frame_bits;
  logic                                  pend_clear;
  logic                                  clear_now;
  logic            [              N-1:0] named;
  logic            [              N-1:0] shadow_active;
  logic            [                3:0] shadow_capture        [     N];
  logic            [          WIR_W-1:0] shadow_instruction    [     N];
  logic            [          WIR_W-1:0] node_instruction      [     N];
  logic            [          WIR_W-1:0] new_instruction       [     N];
  logic            [              N-1:0] node_serial;
  logic            [              N-1:0] instruction_diff;
  logic            [         GROUPS-1:0] group_test;
  logic            [         GROUPS-1:0] group_diff;
  logic                                  settle_cancel;
  logic                                  settle_test_gap;
  logic                                  settle_wir_change;
  logic                                  cancel_pending;
  logic            [              N-1:0] node_active;
  logic            [                3:0] node_capture          [     N];
  node_table_t                           node_table;
  node_table_t                           table_next;
  logic                                  table_write;
  logic                                  table_disagree;
  logic            [              N-1:0] new_active;
  logic            [                3:0] new_capture           [     N];
  logic            [                1:0] settle;
  logic            [    CAPTURE_MAX-1:0] group_windows         [GROUPS];
  logic            [    CAPTURE_MAX-1:0] all_windows;
  logic            [                4:0] capture_max;
  logic            [        FRAME_W-1:0] frame_bits_eff;
  logic            [        FRAME_W-1:0] settle_frame_bits;
  logic            [        FRAME_W-1:0] settle_frame_less_bus;
  logic            [       FRAMES_W-1:0] settle_frames;
  logic                                  abort_take;
  logic                                  abort_wait;
  logic                                  abort_push;
  logic            [  LOW_PRODUCT_W-1:0] product_low;
  logic            [  MID_PRODUCT_W-1:0] product_mid;
  logic            [ HIGH_PRODUCT_W-1:0] product_high;
  logic            [PATTERN_WORDS_W-1:0] last_word;
  logic            [PATTERN_WORDS_W-1:0] words_taken;
  logic            [PATTERN_WORDS_W-1:0] words_taken_next;
  op_t                                   op_in;
  logic                                  op_push;
  logic                                  op_ready;
  op_t                                   op;
  logic                                  op_valid;
  logic                                  op_pop;
  // verilator lint_off UNUSEDSIGNAL
  // Queue level is not needed, ready covers it
  logic            [                2:0] op_count;
  // verilator lint_on UNUSEDSIGNAL

  // Logic BIST
  logic                                  lbist_beat;
  logic                                  lbist_push;
  cpn_net_lbist_t                        lbist_word;
  logic                                  lbist_start_pending;
  cpn_net_lbist_t                        lbist_start_word;
  logic                                  lbist_abort_pending;
  logic                                  lbist_abort_take;
  logic                                  lbist_start_send;
  logic                                  lbist_abort_send;
  logic                                  run_marker_free;
  logic                                  lbist_launched;

  // Output
  geometry_t                             geometry;
  end_op_t                               end_op;
  end_op_t                               op_end;
  logic                                  geometry_write;
  logic                                  geometry_disagree;
  logic            [          SUB_W-1:0] subword;
  logic            [        FRAME_W-1:0] frame_pos;
  logic            [        SHIFT_W-1:0] frames_left;
  logic                                  in_pattern;
  logic            [      PATTERN_W-1:0] pattern;
  logic            [          GAP_W-1:0] gap_left;
  logic                                  marker_pending;
  logic            [        DRAIN_W-1:0] drain_left;
  logic                                  frame_end;
  logic                                  pattern_end;
  logic                                  gate_open;
  logic                                  abort_send;
  cpn_net_marker_t                       marker;
  logic            [      PATTERN_W-1:0] patterns_ahead;
  cpn_net_data_t                         data_out;
  cpn_net_config_t                       end_marker;
  cpn_net_bus_t                          bus_next;
  cpn_net_kind_e                         kind_q;
  logic            [  NET_PAYLOAD_W-1:0] payload_q;

  assign accept = pkt_valid && pkt_ready;
  assign data_beat = accept && !pkt.empty;
  assign stream_beat = data_beat && (pkt.desc.ptype == PKT_STREAM);
  assign config_beat = data_beat && (pkt.desc.ptype == PKT_CONFIG);
  assign config_eop = accept && pkt.eop && (pkt.desc.ptype == PKT_CONFIG);
  assign config_total = config_words + LEN_W'(config_beat);
  assign lbist_beat = data_beat && (pkt.desc.ptype == PKT_LBIST);
  assign pkt_ready = out_of_reset && (settle == '0) && op_ready && !abort_wait;

  // Take an abort only while a pattern is partly taken
  assign abort_take = abort_pattern && net_partial;
  assign abort_push = (abort_take || abort_wait) && op_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) abort_wait <= 1'b0;
    else abort_wait <= (abort_take || abort_wait) && !op_ready;
  end

  // Take nothing in the first cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_of_reset <= 1'b0;
    else out_of_reset <= 1'b1;
  end

  // Count CONFIG words and records
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      config_words <= '0;
      record_phase <= '0;
    end else if (config_eop) begin
      config_words <= '0;
      record_phase <= '0;
    end else if (config_beat) begin
      config_words <= config_words + LEN_W'(1);
      if (config_words >= LEN_W'(2))
        record_phase <= (record_phase == 2'd2) ? 2'd0 : record_phase + 2'd1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_frames_minus1 <= '0;
      pend_clear <= 1'b0;
      pend_frame_bits <= FRAME_W'(B);
      record_word0 <= '0;
      record_word1 <= '0;
    end else if (config_beat) begin
      if (config_words == LEN_W'(0)) begin
        pend_frames_minus1 <= pkt.data[15:0];
        pend_clear <= pkt.data[31];
      end
      if (config_words == LEN_W'(1)) pend_frame_bits <= pkt.data[FRAME_W-1:0];
      if (config_words >= LEN_W'(2) && record_phase == 2'd0) record_word0 <= pkt.data;
      if (config_words >= LEN_W'(2) && record_phase == 2'd1) record_word1 <= pkt.data;
    end
  end

  // Assemble a record on its third word
  assign record_done = config_beat && (config_words >= LEN_W'(2)) && (record_phase == 2'd2);

  always_comb begin
    record = '0;
    record.node = record_word0[NODE_W-1:0];
    record.cfg.active = record_word0[8];
    record.cfg.compare = record_word0[9];
    record.cfg.channels_minus1 = record_word0[14:10];
    record.cfg.slot_offset = record_word0[16+:FRAME_W];
    record.cfg.length_minus1 = record_word1[15:0];
    record.cfg.capture_minus1 = record_word1[19:16];
    record.cfg.compressed = record_word1[20];
    record.cfg.inputs_log2 = record_word1[22:21];
    record.cfg.instruction = record_word1[27:24];
    record.cfg.capture_ce_mask = pkt.data;
  end

  // Check each record on its second word, which holds the instruction. The
  // flag covers complete records only, and a refusal is known by the last word.
  assign record_check = config_beat && (config_words >= LEN_W'(2)) && (record_phase == 2'd1);
  assign record_opcode = pkt.data[27:24];
  assign opcode_unlisted = !cpn_wir_listed(record_opcode);
  assign test_short = cpn_wir_test(record_opcode) && (pkt.data[19:16] == 4'd0);
  assign serial_wide = cpn_wir_serial(
      record_opcode
  ) && ((record_word0[14:10] != 5'd0) || pkt.data[20]);
  assign record_bad = opcode_unlisted || test_short || serial_wide;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      config_refuse <= 1'b0;
      refuse_held   <= 1'b0;
    end else if (config_eop) begin
      config_refuse <= 1'b0;
      refuse_held   <= 1'b0;
    end else if (record_check) begin
      config_refuse <= refuse_held || record_bad;
    end else if (record_done) begin
      refuse_held <= config_refuse;
    end
  end

  // A CONFIG of two words or more ends with an end marker, and changes the
  // table only when accepted
  assign config_take = config_eop && (config_total >= LEN_W'(2));
  assign config_accept = config_take && !config_refuse;

  // Track the active set and capture windows ahead of the chain
  assign clear_now = (config_words == LEN_W'(0)) ? pkt.data[31] : pend_clear;

  always_comb begin
    for (int n = 0; n < N; n++) begin
      if (record_done && record.node == NODE_W'(n)) begin
        new_active[n] = record.cfg.active;
        new_capture[n] = record.cfg.capture_minus1;
        new_instruction[n] = record.cfg.instruction;
      end else if (named[n]) begin
        new_active[n] = shadow_active[n];
        new_capture[n] = shadow_capture[n];
        new_instruction[n] = shadow_instruction[n];
      end else begin
        new_active[n] = clear_now ? 1'b0 : node_active[n];
        new_capture[n] = node_capture[n];
        new_instruction[n] = node_instruction[n];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      named <= '0;
      shadow_active <= '0;
      for (int n = 0; n < N; n++) begin
        shadow_capture[n] <= '0;
        shadow_instruction[n] <= '0;
      end
    end else if (config_eop) begin
      named <= '0;
    end else if (record_done) begin
      for (int n = 0; n < N; n++) begin
        if (record.node == NODE_W'(n)) begin
          named[n] <= 1'b1;
          shadow_active[n] <= record.cfg.active;
          shadow_capture[n] <= record.cfg.capture_minus1;
          shadow_instruction[n] <= record.cfg.instruction;
        end
      end
    end
  end

  // Hold the table in force in a voted register, since it sets the quiet
  // gap and the STREAM refusal
  assign table_write = config_accept;

  always_comb begin
    table_next.any_active = |new_active;
    table_next.active = new_active;
    for (int n = 0; n < N; n++) begin
      table_next.capture_minus1[n] = new_capture[n];
      table_next.instruction[n] = new_instruction[n];
    end
  end

  cpn_tmr_reg #(
      .T          (node_table_t),
      .RESET_VALUE('0)
  ) u_table (
      .clk       (clk),
      .rst_n     (rst_n),
      .write_en  (table_write),
      .write_data(table_next),
      .value     (node_table),
      .disagree  (table_disagree)
  );

  assign node_active = node_table.active;
  assign net_any_active = node_table.any_active;

  always_comb begin
    for (int n = 0; n < N; n++) begin
      node_capture[n] = node_table.capture_minus1[n];
      node_instruction[n] = node_table.instruction[n];
      node_serial[n] = cpn_wir_serial(node_table.instruction[n]);
    end
  end

  // Mark the nodes whose instruction an accepted CONFIG changes, whether
  // active or not
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) instruction_diff <= '0;
    else if (config_take) begin
      for (int n = 0; n < N; n++) begin
        instruction_diff[n] <= !config_refuse && (new_instruction[n] != node_instruction[n]);
      end
    end
  end

  // Settle the new geometry over three cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) settle <= '0;
    else if (config_take) settle <= SETTLE_CYCLES;
    else if (settle == 2'd1) settle <= op_ready ? 2'd0 : 2'd1;
    else if (settle != '0) settle <= settle - 2'd1;
  end

  // Stage the pattern size over the settle cycles: clamp and count frames,
  // form three partial products, then add them into the index of the last
  // payload word
  assign frame_bits_eff = (pend_frame_bits < FRAME_W'(B)) ? FRAME_W'(B) : pend_frame_bits;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_frame_bits <= FRAME_W'(B);
      settle_frame_less_bus <= '0;
      settle_frames <= FRAMES_W'(1);
      product_low <= LOW_PRODUCT_W'(B % (1 << FRAME_LOW_W));
      product_mid <= MID_PRODUCT_W'((B >> FRAME_LOW_W) % (1 << FRAME_MID_W));
      product_high <= HIGH_PRODUCT_W'(B >> FRAME_HIGH_LSB);
      last_word <= '0;
      all_windows <= '0;
      for (int g = 0; g < GROUPS; g++) group_windows[g] <= '0;
    end else if (!settle_cancel) begin
      if (settle == 2'd3) begin
        settle_frame_bits <= frame_bits_eff;
        settle_frames <= FRAMES_W'(pend_frames_minus1) + FRAMES_W'(1);
        for (int g = 0; g < GROUPS; g++) begin
          logic [CAPTURE_MAX-1:0] windows;
          windows = '0;
          for (int i = 0; i < 8; i++) begin
            if (g * 8 + i < N && node_active[g*8+i]) begin
              for (int c = 0; c < CAPTURE_MAX; c++) begin
                if (node_capture[g*8+i] >= 4'(c)) windows[c] = 1'b1;
              end
            end
          end
          group_windows[g] <= windows;
        end
      end
      if (settle == 2'd2) begin
        settle_frame_less_bus <= settle_frame_bits - FRAME_W'(B);
        product_low <= settle_frames * settle_frame_bits[FRAME_LOW_W-1:0];
        product_mid <= settle_frames * settle_frame_bits[FRAME_HIGH_LSB-1:FRAME_LOW_W];
        product_high <= settle_frames * settle_frame_bits[FRAME_W-1:FRAME_HIGH_LSB];
        begin
          logic [CAPTURE_MAX-1:0] windows;
          windows = '0;
          for (int g = 0; g < GROUPS; g++) windows = windows | group_windows[g];
          all_windows <= windows;
        end
      end
      if (settle == 2'd1) begin
        last_word <= PATTERN_WORDS_W'((PRODUCT_W'(product_low) +
            (PRODUCT_W'(product_mid) << FRAME_LOW_W) +
            (PRODUCT_W'(product_high) << FRAME_HIGH_LSB) - PRODUCT_W'(1)) >> 5);
      end
    end
  end

  // Find over the settle cycles whether an instruction changed and whether a
  // pattern runs a host under a test instruction. A refused CONFIG keeps
  // every staged value.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_cancel <= 1'b0;
      group_test <= '0;
      group_diff <= '0;
      settle_test_gap <= 1'b0;
      settle_wir_change <= 1'b0;
    end else begin
      if (config_take) settle_cancel <= config_refuse;
      if (settle == 2'd3) begin
        for (int g = 0; g < GROUPS; g++) begin
          logic test;
          logic diff;
          test = 1'b0;
          diff = 1'b0;
          for (int i = 0; i < 8; i++) begin
            if (g * 8 + i < N) begin
              test = test || (node_active[g*8+i] && cpn_wir_test(node_instruction[g*8+i]));
              diff = diff || instruction_diff[g*8+i];
            end
          end
          group_test[g] <= test;
          group_diff[g] <= diff;
        end
      end
      if (settle == 2'd2) begin
        settle_test_gap   <= |group_test;
        settle_wir_change <= |group_diff;
      end
    end
  end

  // The longest window is the count of ones in the OR of the thermometers
  always_comb begin
    capture_max = '0;
    for (int c = 0; c < CAPTURE_MAX; c++) begin
      if (all_windows[c]) capture_max = 5'(c + 1);
    end
  end

  // Count payload words of the pattern being taken
  assign words_taken_next = (words_taken == last_word) ? '0 : words_taken + PATTERN_WORDS_W'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words_taken <= '0;
      net_partial <= 1'b0;
    end else if (abort_take) begin
      words_taken <= '0;
      net_partial <= 1'b0;
    end else if (stream_beat) begin
      words_taken <= words_taken_next;
      net_partial <= (words_taken != last_word);
    end
  end

  // Parse and check LBIST packets, and follow the run they start
  cpn_lbist_root #(
      .CFG(CFG)
  ) u_lbist (
      .clk          (clk),
      .rst_n        (rst_n),
      .take         (lbist_beat),
      .pkt          (pkt),
      .node_active  (node_active),
      .node_serial  (node_serial),
      .abort_pattern(abort_pattern),
      .push         (lbist_push),
      .push_word    (lbist_word),
      .start_pending(lbist_start_pending),
      .start_word   (lbist_start_word),
      .abort_pending(lbist_abort_pending),
      .abort_take   (lbist_abort_take),
      .start_sent   (lbist_start_send),
      .abort_sent   (lbist_abort_send),
      .busy_any     (busy_any),
      .lbist_refuse (lbist_refuse),
      .net_lbist_run(net_lbist_run),
      .launched     (lbist_launched),
      .done_valid   (done_valid),
      .done_ready   (done_ready),
      .done_map     (done_map)
  );

  // Queue operations for the chain. The entry is chosen from the packet
  // type alone and the push from the handshake, to keep the input short.
  assign end_op.cancel = settle_cancel;
  assign end_op.wir_change = settle_wir_change;
  assign end_op.clear_others = pend_clear;
  assign end_op.geometry = '{
          test_gap: settle_test_gap,
          frame_bits: settle_frame_bits,
          frame_less_bus: settle_frame_less_bus,
          frames_minus1: pend_frames_minus1,
          gap: capture_max + 5'(CAPTURE_MARGIN)
      };
  assign op_push = stream_beat || record_done || (settle == 2'd1 && op_ready) || abort_push ||
      lbist_push;

  always_comb begin
    op_in.kind = OP_DATA;
    op_in.payload = NET_PAYLOAD_W'(pkt.data);
    if (settle != '0) begin
      op_in.kind = OP_END;
      op_in.payload = NET_PAYLOAD_W'(end_op);
    end else if (abort_pattern || abort_wait) begin
      op_in.kind = OP_ABORT;
    end else if (pkt.desc.ptype == PKT_CONFIG) begin
      op_in.kind = OP_RECORD;
      op_in.payload = record;
    end else if (pkt.desc.ptype == PKT_LBIST) begin
      op_in.kind = OP_LBIST;
      op_in.payload = NET_PAYLOAD_W'(lbist_word);
    end
  end

  cpn_fifo #(
      .T    (op_t),
      .DEPTH(4)
  ) u_ops (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (op_push),
      .in_ready (op_ready),
      .in_data  (op_in),
      .out_valid(op_valid),
      .out_ready(op_pop),
      .out_data (op),
      .count    (op_count)
  );

  // Geometry of the running pattern
  assign op_end = end_op_t'(op.payload[$bits(end_op_t)-1:0]);
  assign geometry_write = op_valid && op_pop && (op.kind == OP_END) && !op_end.cancel;

  cpn_tmr_reg #(
      .T          (geometry_t),
      .RESET_VALUE(GEOMETRY_RESET)
  ) u_geometry (
      .clk       (clk),
      .rst_n     (rst_n),
      .write_en  (geometry_write),
      .write_data(op_end.geometry),
      .value     (geometry),
      .disagree  (geometry_disagree)
  );

  // Place the next bus word in its frame
  assign frame_end = (frame_pos >= geometry.frame_less_bus);
  assign pattern_end = frame_end && (frames_left == '0);
  assign patterns_ahead = pattern - logs_done;
  assign gate_open = in_pattern || (patterns_ahead <= PATTERN_W'(1));
  assign abort_send = !marker_pending && (gap_left == '0) && op_valid && (op.kind == OP_ABORT);

  // Send START or the run's abort marker once every record has gone. Both
  // wait until the merger has read the kept results, which they change.
  assign run_marker_free = !marker_pending && (gap_left == '0) && !op_valid && !lbist_reading;
  assign lbist_abort_send = run_marker_free && lbist_abort_pending;
  assign lbist_start_send = run_marker_free && lbist_start_pending;

  always_comb begin
    data_out = '0;
    data_out.first = !in_pattern;
    data_out.bank = pattern[0];
    data_out.frames_left = frames_left;
    data_out.frame_pos = frame_pos;
    data_out.split = frame_end ? 6'(geometry.frame_bits - frame_pos) : 6'(B);
    data_out.data = WORD_W'(op.payload[WORD_W-1:0] >> (subword * B));
    if (B < WORD_W) data_out.data = data_out.data & WORD_W'((64'd1 << B) - 1);
    end_marker = '0;
    end_marker.last = 1'b1;
    end_marker.clear_others = op_end.clear_others && !op_end.cancel;
    end_marker.cancel = op_end.cancel;
    marker = '{pattern_abort: abort_send || lbist_abort_send, pattern: pattern};
  end

  // Sequence words, markers and gaps
  always_comb begin
    bus_next.kind = NET_IDLE;
    bus_next.payload = '0;
    op_pop = 1'b0;
    if (marker_pending) begin
      bus_next.kind = NET_MARKER;
      bus_next.payload = NET_PAYLOAD_W'(marker);
    end else if (gap_left == '0 && op_valid) begin
      case (op.kind)
        OP_DATA: begin
          if (gate_open) begin
            bus_next.kind = NET_DATA;
            bus_next.payload = NET_PAYLOAD_W'(data_out);
            op_pop = pattern_end || (subword == SUB_W'(SUBWORDS - 1));
          end
        end
        OP_RECORD: begin
          bus_next.kind = NET_CONFIG;
          bus_next.payload = op.payload;
          op_pop = 1'b1;
        end
        OP_ABORT: begin
          bus_next.kind = NET_MARKER;
          bus_next.payload = NET_PAYLOAD_W'(marker);
          op_pop = 1'b1;
        end
        OP_LBIST: begin
          bus_next.kind = NET_LBIST;
          bus_next.payload = op.payload;
          op_pop = 1'b1;
        end
        default: begin
          bus_next.kind = NET_CONFIG;
          bus_next.payload = end_marker;
          op_pop = 1'b1;
        end
      endcase
    end else if (lbist_abort_send) begin
      bus_next.kind = NET_MARKER;
      bus_next.payload = NET_PAYLOAD_W'(marker);
    end else if (lbist_start_send) begin
      bus_next.kind = NET_LBIST;
      bus_next.payload = NET_PAYLOAD_W'(lbist_start_word);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      subword <= '0;
      frame_pos <= '0;
      frames_left <= '0;
      in_pattern <= 1'b0;
      pattern <= '0;
      gap_left <= '0;
      marker_pending <= 1'b0;
    end else if (marker_pending) begin
      marker_pending <= 1'b0;
      pattern <= pattern + PATTERN_W'(1);
      gap_left <= GAP_W'(geometry.gap) + (geometry.test_gap ? TEST_GAP : '0);
    end else if (gap_left != '0) begin
      gap_left <= gap_left - GAP_W'(1);
    end else if (abort_send) begin
      // Restart at frame zero, and hold the chain for the margin so that the
      // dropped pattern's last compares are logged before the next first word
      in_pattern <= '0;
      subword <= '0;
      frame_pos <= '0;
      frames_left <= geometry.frames_minus1;
      gap_left <= GAP_W'(CAPTURE_MARGIN);
    end else if (lbist_abort_send) begin
      gap_left <= GAP_W'(CAPTURE_MARGIN);
    end else if (bus_next.kind == NET_DATA) begin
      in_pattern <= !pattern_end;
      marker_pending <= pattern_end;
      if (pattern_end) begin
        subword <= '0;
        frame_pos <= '0;
        frames_left <= geometry.frames_minus1;
      end else begin
        subword   <= (subword == SUB_W'(SUBWORDS - 1)) ? '0 : subword + SUB_W'(1);
        frame_pos <= frame_end ? frame_pos - geometry.frame_less_bus : frame_pos + FRAME_W'(B);
        if (frame_end) frames_left <= frames_left - SHIFT_W'(1);
      end
    end else if (geometry_write) begin
      // Keep every word away from the hosts while they load their WIRs
      frames_left <= op_end.geometry.frames_minus1;
      if (op_end.wir_change) gap_left <= GAP_W'(WIR_GAP);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) kind_q <= NET_IDLE;
    else kind_q <= bus_next.kind;
  end

  always_ff @(posedge clk) begin
    payload_q <= bus_next.payload;
  end

  assign bus_out = '{kind: kind_q, payload: payload_q};

  // Follow a refused CONFIG until its cancel marker has left
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cancel_pending <= 1'b0;
    else if (config_take && config_refuse) cancel_pending <= 1'b1;
    else if (op_valid && op_pop && op.kind == OP_END && op_end.cancel) cancel_pending <= 1'b0;
  end

  // Report the chain drained once the last word has been logged
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_left  <= '0;
      net_drained <= 1'b1;
    end else begin
      if (bus_next.kind != NET_IDLE) drain_left <= DRAIN_W'(DRAIN_CYCLES);
      else if (drain_left != '0) drain_left <= drain_left - DRAIN_W'(1);
      net_drained <= !accept && !abort_take && !abort_wait && !op_valid && !marker_pending &&
          (gap_left == '0) && !lbist_abort_take &&
          (settle == '0) && !lbist_start_pending && !lbist_abort_pending &&
          (drain_left <= DRAIN_W'(1)) && (bus_next.kind == NET_IDLE);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) pkt_valid && !pkt_ready |=> pkt_valid)
  else $error("cpn_net_root: packet valid dropped while stalled");
  assert property (@(posedge clk) disable iff (!rst_n)
      pkt_valid |-> pkt.desc.ptype inside {PKT_STREAM, PKT_CONFIG, PKT_LBIST})
  else $error("cpn_net_root: packet of another type");
  assert property (@(posedge clk) disable iff (!rst_n) config_beat |-> !net_partial)
  else $error("cpn_net_root: CONFIG while a pattern is partly taken");
  assert property (@(posedge clk) disable iff (!rst_n) op_push |-> op_ready)
  else $error("cpn_net_root: operation queue overrun");
  assert property (@(posedge clk) disable iff (!rst_n) gap_left != '0 |-> bus_next.kind == NET_IDLE)
  else $error("cpn_net_root: word sent inside the capture gap");
  assert property (@(posedge clk) disable iff (!rst_n) bus_next.kind == NET_DATA && !in_pattern
      |-> patterns_ahead <= PATTERN_W'(1))
  else $error("cpn_net_root: pattern started before its log bank was read");
  assert property (@(posedge clk) disable iff (!rst_n) geometry_disagree |=> !geometry_disagree);
  assert property (@(posedge clk) disable iff (!rst_n) table_disagree |=> !table_disagree);
  assert property (@(posedge clk) disable iff (!rst_n) abort_pattern |-> !pkt_valid)
  else $error("cpn_net_root: abort inside a packet");
  assert property (@(posedge clk) disable iff (!rst_n) abort_send |-> in_pattern)
  else $error("cpn_net_root: abort marker outside a pattern");
  assert property (@(posedge clk) disable iff (!rst_n) abort_wait |-> !net_partial && !accept)
  else $error("cpn_net_root: words taken while an abort waits");
  assert property (@(posedge clk) disable iff (!rst_n) stream_beat || config_beat |-> !net_lbist_run)
  else $error("cpn_net_root: STREAM or CONFIG taken while a logic BIST run is in progress");
  assert property (@(posedge clk) disable iff (!rst_n) lbist_beat |-> !net_partial)
  else $error("cpn_net_root: LBIST while a pattern is partly taken");
  assert property (@(posedge clk) disable iff (!rst_n)
      bus_next.kind == NET_DATA |-> !lbist_launched && !lbist_start_send)
  else $error("cpn_net_root: data word sent while a logic BIST run is in progress");
  assert property (@(posedge clk) disable iff (!rst_n)
      lbist_start_send || lbist_abort_send |-> !lbist_reading)
  else $error("cpn_net_root: run marker while the merger reads logic BIST results");
  assert property (@(posedge clk) disable iff (!rst_n) lbist_abort_send |-> !in_pattern)
  else $error("cpn_net_root: run abort marker inside a pattern");
  assert property (@(posedge clk) disable iff (!rst_n) lbist_start_send || lbist_abort_send
      |-> net_lbist_run)
  else $error("cpn_net_root: run marker outside a run");
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid && bus_next.kind == NET_CONFIG && op.kind == OP_END && op_end.wir_change
      |=> (bus_next.kind == NET_IDLE) [* WIR_GAP])
  else $error("cpn_net_root: word sent inside the WIR gap");
  assert property (@(posedge clk) disable iff (!rst_n)
      bus_next.kind == NET_MARKER && !marker.pattern_abort && geometry.test_gap
      |=> (bus_next.kind == NET_IDLE) [* (N + CAPTURE_MARGIN + 1)])
  else $error("cpn_net_root: pattern under a test instruction without its grown gap");
  assert property (@(posedge clk) disable iff (!rst_n) config_take && config_refuse
      |=> node_table == $past(
      node_table
  ))
  else $error("cpn_net_root: refused CONFIG changed the node table");
  assert property (@(posedge clk) disable iff (!rst_n) settle != '0 && settle_cancel |=> $stable(
      last_word
  ) && $stable(
      all_windows
  ))
  else $error("cpn_net_root: refused CONFIG changed the pattern size or gap");
  assert property (@(posedge clk) disable iff (!rst_n) geometry_write |-> !op_end.cancel)
  else $error("cpn_net_root: cancel marker wrote the geometry");
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid && bus_next.kind == NET_CONFIG && op.kind == OP_END && op_end.cancel
      |-> cancel_pending)
  else $error("cpn_net_root: cancel marker without a refused CONFIG");
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid && op.kind == OP_END && op_end.cancel |-> !op_end.wir_change)
  else $error("cpn_net_root: refused CONFIG starts a WIR gap");
  assert property (@(posedge clk) disable iff (!rst_n) config_take |-> settle == '0)
  else $error("cpn_net_root: CONFIG ended while the previous one settles");

endmodule
