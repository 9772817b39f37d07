// MBIST sequencer testbench with wrappers and faulty macros

// Only rtl/ is counted, so the testbench carries no coverage points
/* verilator coverage_off */

module tb_mbist
  import cpn_pkg::*;
#(
    parameter int CONFIG = 0
);

  // Two engines over 40 small macros of two geometries
  localparam cpn_cfg_t CFG_MANY = '{
      build: BUILD_GROUND,
      num_nodes: 1,
      bus_width: 32,
      channels: 1,
      log_depth: 1,
      num_macros: 40,
      geom: '{GEOM_WIDE, GEOM_LARGE, GEOM_MID, GEOM_SMALL},
      macro_type: {{(MAX_MACROS - 40) {2'd0}}, {20{2'd1, 2'd0}}},
      idcode: 32'h1CA5_E001
  };

  localparam cpn_cfg_t CFG = (CONFIG == 0) ? CPN_CFG_DEFAULT : CFG_MANY;
  localparam int M = CFG.num_macros;
  localparam int E = cpn_num_engines(CFG);
  localparam logic [15:0] ENGINES = 16'((1 << E) - 1);
  localparam int MAX_RAW_DEPTH = max_raw_depth(CFG);

  function automatic int max_raw_depth(input cpn_cfg_t cfg);
    int most;
    most = 0;
    for (int m = 0; m < cfg.num_macros; m++) begin
      if (int'(cpn_raw_depth(cpn_macro_geom(cfg, m))) > most) begin
        most = int'(cpn_raw_depth(cpn_macro_geom(cfg, m)));
      end
    end
    return most;
  endfunction
  localparam int CYCLE_LIMIT = 2_000_000;

  import "DPI-C" function void cpn_repair_begin(
    input int depth,
    input int width,
    input int col_mux,
    input int spare_cols,
    input int spare_rows,
    input int mirror
  );
  import "DPI-C" function int cpn_fault_map_generate(input int unsigned seed);
  import "DPI-C" function int cpn_fault_map_cell(
    input  int index,
    output int raw_row,
    output int phys_col
  );
  import "DPI-C" function int cpn_repair_solve(output longint unsigned word);
  import "DPI-C" function int cpn_repair_check(input longint unsigned word);

  logic                                 clk;
  logic                                 rst_n;
  logic                                 pkt_valid;
  logic                                 pkt_ready;
  cpn_pkt_beat_t                        pkt;
  logic                                 repair_ready;
  logic             [        SEQ_W-1:0] expected_port;
  logic             [        SEQ_W-1:0] expected_mailbox;
  cpn_bist_op_t                         bist_op             [M];
  logic                                 bist_sel            [M];
  logic                                 bist_raw            [M];
  logic                                 bist_clear          [M];
  cpn_bist_fail_t                       bist_fail           [M];
  logic                                 bist_sticky         [M];
  logic                                 rb_valid;
  logic                                 rb_ready;
  cpn_rb_req_t                          rb_req;
  logic                                 rb_rsp_valid;
  cpn_rb_rsp_t                          rb_rsp;
  logic                                 res_valid;
  logic                                 res_ready;
  cpn_resp_beat_t                       res;
  logic                                 ack_valid;
  logic                                 ack_ready;
  cpn_ack_evt_t                         ack;
  logic                                 unrepairable;
  logic             [  MAX_ENGINES-1:0] busy;

  logic                                 wrap_rb_valid       [M];
  cpn_rb_req_t                          wrap_rb_req         [M];
  logic                                 wrap_rsp_valid      [M];
  cpn_rb_rsp_t                          wrap_rsp            [M];
  cpn_raw_req_t                         raw_req             [M];
  logic             [MAX_RAW_WIDTH-1:0] raw_rdata           [M];
  logic                                 bist_active         [M];
  cpn_repair_word_t                     repair_word         [M];

  // Faulty raw macros: stuck-at cells applied on read
  logic             [MAX_RAW_WIDTH-1:0] cells               [M] [MAX_RAW_DEPTH];
  logic             [MAX_RAW_WIDTH-1:0] stuck_mask          [M] [int];
  logic             [MAX_RAW_WIDTH-1:0] stuck_value         [M] [int];

  longint unsigned                      cycle;
  int                                   errors;
  logic             [       WORD_W-1:0] result_words        [$];
  cpn_ack_evt_t                         acks                [$];
  cpn_rb_req_t                          writes              [$];
  int                                   unrepairable_pulses;

  cpn_mbist #(
      .CFG(CFG)
  ) u_mbist (
      .clk(clk),
      .rst_n(rst_n),
      .pkt_valid(pkt_valid),
      .pkt_ready(pkt_ready),
      .pkt(pkt),
      .repair_ready(repair_ready),
      .result_route(DEST_PORT),
      .expected_port(expected_port),
      .expected_mailbox(expected_mailbox),
      .bist_op(bist_op),
      .bist_sel(bist_sel),
      .bist_raw(bist_raw),
      .bist_clear(bist_clear),
      .bist_fail(bist_fail),
      .bist_sticky(bist_sticky),
      .rb_valid(rb_valid),
      .rb_ready(rb_ready),
      .rb_req(rb_req),
      .rb_rsp_valid(rb_rsp_valid),
      .rb_rsp(rb_rsp),
      .res_valid(res_valid),
      .res_ready(res_ready),
      .res(res),
      .ack_valid(ack_valid),
      .ack_ready(ack_ready),
      .ack(ack),
      .unrepairable(unrepairable),
      .busy(busy)
  );

  for (genvar m = 0; m < M; m++) begin : g_macro
    logic                     unused_ecc_valid;
    logic [             15:0] unused_ecc_col;
    logic [              7:0] unused_ecc_lost;
    logic [MAX_MEM_WIDTH-1:0] unused_func_rdata;

    cpn_mem_wrap #(
        .GEOM(cpn_macro_geom(CFG, m))
    ) u_wrap (
        .clk(clk),
        .rst_n(rst_n),
        .rb_req_valid(wrap_rb_valid[m]),
        .rb_req(wrap_rb_req[m]),
        .rb_rsp_valid(wrap_rsp_valid[m]),
        .rb_rsp(wrap_rsp[m]),
        .bist_op(bist_op[m]),
        .bist_sel(bist_sel[m]),
        .bist_raw(bist_raw[m]),
        .bist_clear(bist_clear[m]),
        .bist_fail(bist_fail[m]),
        .bist_sticky(bist_sticky[m]),
        .func_req('0),
        .func_rdata(unused_func_rdata),
        .bist_active(bist_active[m]),
        .raw_req(raw_req[m]),
        .raw_rdata(raw_rdata[m]),
        .ecc_event('0),
        .repair_word(repair_word[m]),
        .ecc_phys_valid(unused_ecc_valid),
        .ecc_phys_col(unused_ecc_col),
        .ecc_phys_ready(1'b0),
        .ecc_lost(unused_ecc_lost)
    );

    // Synchronous raw macro, data in the cycle after the request
    always @(posedge clk) begin
      if (raw_req[m].en) begin
        int address;
        address = int'(raw_req[m].addr);
        if (raw_req[m].we) begin
          cells[m][address] <= raw_req[m].wdata;
        end else if (stuck_mask[m].exists(address)) begin
          raw_rdata[m] <= (cells[m][address] & ~stuck_mask[m][address]) |
              (stuck_value[m][address] & stuck_mask[m][address]);
        end else begin
          raw_rdata[m] <= cells[m][address];
        end
      end
    end
  end

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Repair bus stand-in: grant at once, deliver to the wrapper a cycle later
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) begin
      $display("FAIL mbist_watchdog (no end after %0d cycles)", cycle);
      $finish;
    end
    for (int m = 0; m < M; m++) begin
      wrap_rb_valid[m] <= rb_valid && rb_ready && int'(rb_req.macro) == m;
      wrap_rb_req[m]   <= rb_req;
    end
    if (rb_valid && rb_ready) writes.push_back(rb_req);
    if (res_valid && res_ready) result_words.push_back(res.data);
    if (ack_valid && ack_ready) acks.push_back(ack);
    if (unrepairable) unrepairable_pulses <= unrepairable_pulses + 1;
  end

  assign rb_ready = rb_valid;
  assign rb_rsp_valid = 1'b0;
  assign rb_rsp = '0;
  assign res_ready = 1'b1;
  assign ack_ready = 1'b1;

  // Send one MBIST packet, word by word
  task automatic send(input logic [WORD_W-1:0] words[$], input logic ack_req, input int seq,
                      output int waited, input cpn_src_e src = SRC_PORT);
    waited = 0;
    for (int i = 0; i < words.size(); i++) begin
      pkt_valid <= 1'b1;
      pkt.desc.ptype <= PKT_MBIST;
      pkt.desc.src <= src;
      pkt.desc.ack_req <= ack_req;
      pkt.desc.length <= LEN_W'(words.size());
      pkt.desc.seq <= SEQ_W'(seq);
      pkt.sop <= i == 0;
      pkt.eop <= i == words.size() - 1;
      pkt.empty <= 1'b0;
      pkt.data <= words[i];
      @(posedge clk);
      while (!pkt_ready) begin
        waited++;
        @(posedge clk);
      end
    end
    pkt_valid <= 1'b0;
  endtask

  // March C- with a solid background
  function automatic logic [WORD_W-1:0] element(input logic down, input int ops,
                                                input cpn_march_op_e op0, input cpn_march_op_e op1);
    cpn_march_elem_t value;
    value = '0;
    value.down = down;
    value.ops_minus1 = 3'(ops - 1);
    value.bg = BG_SOLID;
    value.ops[0] = op0;
    value.ops[1] = op1;
    return value;
  endfunction

  function automatic void check(input string name, input logic ok, input string detail);
    if (!ok) begin
      $display("FAIL %s (%s)", name, detail);
      errors++;
    end else begin
      $display("PASS %s", name);
    end
  endfunction

  task automatic wait_results(input int count);
    int limit;
    limit = 0;
    while (result_words.size() < 4 * count && limit < 1_000_000) begin
      @(posedge clk);
      limit++;
    end
  endtask

  task automatic load_geometry(input int m);
    cpn_geom_t geom;
    geom = cpn_macro_geom(CFG, m);
    cpn_repair_begin(int'(geom.depth), int'(geom.width), int'(geom.col_mux), int'(geom.spare_cols),
                     int'(geom.spare_rows), int'(geom.mirror));
  endtask

  initial begin
    int seed;
    logic [WORD_W-1:0] words[$];
    logic expected_repairable[M];
    logic has_faults[M];
    int waited;
    int first_pulses;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("mbist: serial run with analysis and apply, then a repaired parallel run, seed %0d",
             seed);
    cycle = 0;
    errors = 0;
    unrepairable_pulses = 0;
    pkt_valid = 1'b0;
    pkt = '0;
    repair_ready = 1'b0;
    expected_port = '0;
    expected_mailbox = '0;
    rst_n = 1'b0;
    for (int m = 0; m < M; m++) begin
      wrap_rb_valid[m] = 1'b0;
      wrap_rb_req[m]   = '0;
    end

    // Inject stuck-at cells from seeded fault maps; the last macro stays clean
    for (int m = 0; m < M; m++) begin
      cpn_geom_t geom;
      int cells_count;
      longint unsigned word;
      geom = cpn_macro_geom(CFG, m);
      load_geometry(m);
      cells_count   = (m == M - 1) ? 0 : cpn_fault_map_generate(seed * 16 + m);
      has_faults[m] = cells_count != 0;
      for (int i = 0; i < cells_count; i++) begin
        int row;
        int phys;
        int io;
        int select;
        int colsel;
        int address;
        void'(cpn_fault_map_cell(i, row, phys));
        io = phys / int'(geom.col_mux);
        select = phys % int'(geom.col_mux);
        colsel = (geom.mirror && io % 2 == 1) ? int'(geom.col_mux) - 1 - select : select;
        address = row * int'(geom.col_mux) + colsel;
        if (!stuck_mask[m].exists(address)) begin
          stuck_mask[m][address]  = '0;
          stuck_value[m][address] = '0;
        end
        stuck_mask[m][address][io]  = 1'b1;
        stuck_value[m][address][io] = 1'($urandom_range(0, 1));
      end
      expected_repairable[m] = cells_count == 0 ? 1'b1 : cpn_repair_solve(word) != 0;
      if (expected_repairable[m]) begin
        $display("  macro %0d: %0d faulty cells, repairable", m, cells_count);
      end else begin
        $display("  macro %0d: %0d faulty cells, unrepairable", m, cells_count);
      end
    end

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // Packets wait for the boot load
    words = {32'h0, 32'h0};
    fork
      send(words, 1'b1, 0, waited);
      begin
        repeat (20) @(posedge clk);
        repair_ready <= 1'b1;
      end
    join
    check("mbist_waits_for_repair_ready", waited >= 19, $sformatf("waited %0d", waited));
    repeat (5) @(posedge clk);
    check("mbist_ack_after_load_only",
          acks.size() == 1 && !acks[0].error && acks[0].desc.ptype == PKT_MBIST, $sformatf(
          "%0d acks", acks.size()));

    // Wrong length is refused
    words = {32'h0001_0000, 32'hF, 32'h0};
    send(words, 1'b0, 1, waited);
    repeat (5) @(posedge clk);
    check("mbist_refuses_wrong_length",
          acks.size() == 2 && acks[1].error && acks[1].cause == CAUSE_REFUSED && busy == '0,
          $sformatf("%0d acks", acks.size()));

    // Refusals carry the expected number of their source at the last word
    expected_port <= 16'h3A5C;
    expected_mailbox <= 16'hC5A3;
    fork
      send(words, 1'b0, 2, waited);
      begin
        @(posedge clk);
        expected_port <= 16'h3A5D;
      end
    join
    send({32'h0}, 1'b0, 7, waited, SRC_MAILBOX);
    repeat (5) @(posedge clk);
    check("mbist_refusal_expected_numbers",
          acks.size() == 4 && acks[2].error && acks[2].desc.src == SRC_PORT &&
          acks[2].count_written == 16'h3A5D && acks[3].error && acks[3].desc.src == SRC_MAILBOX &&
          acks[3].desc.seq == 7 && acks[3].count_written == 16'hC5A3,
          $sformatf("%0d acks, expected numbers %04x and %04x", acks.size(),
          (acks.size() > 2) ? acks[2].count_written : 16'h0,
          (acks.size() > 3) ? acks[3].count_written : 16'h0));
    while (acks.size() > 2) void'(acks.pop_back());

    // Serial run with analysis and apply, loading March C-
    words = {
      32'h005D_0000 | 32'(ENGINES),
      32'hFFFF_FFFF,
      element(1'b0, 1, MARCH_W0, MARCH_W0),
      element(1'b0, 2, MARCH_R0, MARCH_W1),
      element(1'b0, 2, MARCH_R1, MARCH_W0),
      element(1'b1, 2, MARCH_R0, MARCH_W1),
      element(1'b1, 2, MARCH_R1, MARCH_W0),
      element(1'b0, 1, MARCH_R0, MARCH_R0)
    };
    send(words, 1'b1, 2, waited);

    // A parallel repaired run sent at once waits for the engine
    words = {32'h0002_0000 | 32'(ENGINES), 32'hFFFF_FFFF};
    send(words, 1'b1, 3, waited);
    check("mbist_waits_for_busy_engine", waited > 1000, $sformatf("waited %0d", waited));
    repeat (3) @(posedge clk);
    check("mbist_ack_when_run_starts", acks.size() == 4 && !acks[2].error && !acks[3].error,
          $sformatf("%0d acks", acks.size()));

    wait_results(M + E);
    repeat (5) @(posedge clk);
    check("mbist_result_count", result_words.size() == 4 * (M + E), $sformatf(
          "%0d words", result_words.size()));

    // One serial packet per macro, one parallel packet per engine
    begin
      int serial_seen[M];
      int parallel_seen[E];
      int expected_writes;
      logic [WORD_W-1:0] expected_fail[E];
      first_pulses = 0;
      expected_writes = 0;
      for (int m = 0; m < M; m++) serial_seen[m] = 0;
      for (int e = 0; e < E; e++) begin
        parallel_seen[e] = 0;
        expected_fail[e] = '0;
      end
      for (int m = 0; m < M; m++) begin
        if (!expected_repairable[m]) expected_fail[m/32][m%32] = 1'b1;
        if (has_faults[m] && expected_repairable[m]) expected_writes++;
      end
      for (int p = 0; 4 * p + 3 < result_words.size(); p++) begin
        logic [WORD_W-1:0] head;
        longint unsigned word;
        logic ok;
        int m;
        int e;
        head = result_words[4*p];
        word = {result_words[4*p+3], result_words[4*p+2]};
        e = int'(head[3:0]);
        if (head[4]) begin
          // Serial packet of one macro
          m = int'(head[16:8]);
          serial_seen[m]++;
          load_geometry(m);
          if (m != M - 1) void'(cpn_fault_map_generate(seed * 16 + m));
          ok = e == m / 32 && head[17] && head[7] == (m == M - 1 || m % 32 == 31) &&
              head[18] == expected_repairable[m] &&
              result_words[4*p+1] == (has_faults[m] ? 1 << (m % 32) : 0);
          if (head[18]) ok = ok && cpn_repair_check(word) != 0;
          ok = ok && head[19] == (head[18] && has_faults[m]);
          if (!head[18]) first_pulses++;
          check($sformatf("mbist_serial_macro%0d", m), ok, $sformatf(
                "head %08h fail %08h word %016h", head, result_words[4*p+1], word));
        end else begin
          // Repaired parallel run passes every repaired macro
          parallel_seen[e]++;
          check($sformatf("mbist_parallel_repaired_engine%0d", e),
                head[7] && head[5] && result_words[4*p+1] == expected_fail[e], $sformatf(
                "head %08h fail %08h, expected %08h", head, result_words[4*p+1], expected_fail[e]));
        end
      end
      for (int m = 0; m < M; m++) begin
        if (serial_seen[m] != 1) check($sformatf("mbist_serial_macro%0d_once", m), 1'b0, "");
      end
      for (int e = 0; e < E; e++) begin
        if (parallel_seen[e] != 1) check($sformatf("mbist_parallel_engine%0d_once", e), 1'b0, "");
      end
      // Pulses of engines in the same cycle merge into one
      check(
          "mbist_unrepairable_pulses",
          (unrepairable_pulses == 0) == (first_pulses == 0) && unrepairable_pulses <= first_pulses,
          $sformatf("%0d pulses for %0d unrepairable", unrepairable_pulses, first_pulses));
      check("mbist_repair_writes", writes.size() == expected_writes, $sformatf(
            "%0d writes, %0d expected", writes.size(), expected_writes));
    end

    if (errors != 0) begin
      $display("mbist: %0d checks failed", errors);
      $fatal(1);
    end
    $display("mbist: all checks passed in %0d cycles", cycle);
    $finish;
  end

endmodule
