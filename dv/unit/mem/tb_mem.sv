// Memory wrapper and repair bus unit testbench

// Only rtl/ is counted, so the testbench carries no coverage points
/* verilator coverage_off */

`timescale 1ns / 1ps

module tb_mem;
  import cpn_pkg::*;

  localparam cpn_cfg_t CFG = CPN_CFG_DEFAULT;
  localparam int M = int'(CFG.num_macros);
  localparam int LEVELS = (M <= 8) ? 0 : (M <= 64) ? 1 : 2;
  localparam int RB_LATENCY = 3 + 2 * LEVELS;
  localparam longint WATCHDOG = 400000;

  typedef logic [MAX_RAW_WIDTH-1:0] raw_word_t;
  typedef logic [MAX_MEM_WIDTH-1:0] mem_word_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------

  logic repair_ready;
  logic src_valid[RB_SOURCES];
  logic src_ready[RB_SOURCES];
  cpn_rb_req_t src_req[RB_SOURCES];
  logic rsp_valid;
  cpn_rb_rsp_t rsp;
  logic wrap_req_valid[M];
  cpn_rb_req_t wrap_req[M];
  logic wrap_rsp_valid[M];
  cpn_rb_rsp_t wrap_rsp[M];

  logic pkt_valid;
  logic pkt_ready;
  cpn_pkt_beat_t pkt;
  logic writer_valid;
  cpn_rb_req_t writer_req;
  logic ack_valid;
  logic ack_ready;
  cpn_ack_evt_t ack;

  cpn_bist_op_t bist_op[M];
  logic bist_sel[M];
  logic bist_raw[M];
  logic bist_clear[M];
  cpn_bist_fail_t bist_fail[M];
  logic bist_sticky[M];
  cpn_mem_req_t func_req[M];
  mem_word_t func_rdata[M];
  logic bist_active[M];
  cpn_raw_req_t raw_req[M];
  raw_word_t raw_rdata[M];
  cpn_ecc_event_t ecc_event[M];
  cpn_repair_word_t repair_word[M];
  logic ecc_phys_valid[M];
  logic [15:0] ecc_phys_col[M];
  logic ecc_phys_ready[M];
  logic [7:0] ecc_lost[M];

  // Sources other than the writer are driven by the testbench
  logic tb_src_valid[RB_SOURCES];
  cpn_rb_req_t tb_src_req[RB_SOURCES];

  for (genvar s = 0; s < RB_SOURCES; s++) begin : g_src
    if (s == int'(RB_SRC_PACKET)) begin : g_writer
      assign src_valid[s] = writer_valid;
      assign src_req[s]   = writer_req;
    end else begin : g_tb
      assign src_valid[s] = tb_src_valid[s];
      assign src_req[s]   = tb_src_req[s];
    end
  end

  cpn_repair_bus #(
      .CFG(CFG)
  ) u_bus (
      .clk(clk),
      .rst_n(rst_n),
      .repair_ready(repair_ready),
      .src_valid(src_valid),
      .src_ready(src_ready),
      .src_req(src_req),
      .rsp_valid(rsp_valid),
      .rsp(rsp),
      .wrap_req_valid(wrap_req_valid),
      .wrap_req(wrap_req),
      .wrap_rsp_valid(wrap_rsp_valid),
      .wrap_rsp(wrap_rsp)
  );

  cpn_repair_writer #(
      .CFG(CFG)
  ) u_writer (
      .clk(clk),
      .rst_n(rst_n),
      .repair_ready(repair_ready),
      .pkt_valid(pkt_valid),
      .pkt_ready(pkt_ready),
      .pkt(pkt),
      .rb_valid(writer_valid),
      .rb_ready(src_ready[RB_SRC_PACKET]),
      .rb_req(writer_req),
      .rb_rsp_valid(rsp_valid),
      .rb_rsp(rsp),
      .ack_valid(ack_valid),
      .ack_ready(ack_ready),
      .ack(ack)
  );

  // Behavioral raw macros, sparse, with stuck-at faults applied on read
  raw_word_t raw_mem[M][int];
  raw_word_t col_stuck1[M];
  raw_word_t col_stuck0[M];
  raw_word_t cell_stuck1[M][int];

  function automatic raw_word_t raw_init(int m, int addr);
    raw_word_t value;
    for (int i = 0; i < 5; i++) begin
      value[i*32+:32] = 32'(addr) * 32'h9E37_79B1 ^ 32'(m * 7919 + i * 104729) ^ 32'h5A5A_1234;
    end
    return value;
  endfunction

  for (genvar m = 0; m < M; m++) begin : g_mac
    localparam cpn_geom_t GEOM = cpn_macro_geom(CFG, m);
    localparam int RAW_W = int'(cpn_raw_width(GEOM));
    localparam raw_word_t RAW_MASK = raw_word_t'({RAW_W{1'b1}});

    cpn_mem_wrap #(
        .GEOM(cpn_macro_geom(CFG, m))
    ) u_wrap (
        .clk(clk),
        .rst_n(rst_n),
        .rb_req_valid(wrap_req_valid[m]),
        .rb_req(wrap_req[m]),
        .rb_rsp_valid(wrap_rsp_valid[m]),
        .rb_rsp(wrap_rsp[m]),
        .bist_op(bist_op[m]),
        .bist_sel(bist_sel[m]),
        .bist_raw(bist_raw[m]),
        .bist_clear(bist_clear[m]),
        .bist_fail(bist_fail[m]),
        .bist_sticky(bist_sticky[m]),
        .func_req(func_req[m]),
        .func_rdata(func_rdata[m]),
        .bist_active(bist_active[m]),
        .raw_req(raw_req[m]),
        .raw_rdata(raw_rdata[m]),
        .ecc_event(ecc_event[m]),
        .repair_word(repair_word[m]),
        .ecc_phys_valid(ecc_phys_valid[m]),
        .ecc_phys_col(ecc_phys_col[m]),
        .ecc_phys_ready(ecc_phys_ready[m]),
        .ecc_lost(ecc_lost[m])
    );

    always @(posedge clk) begin
      if (raw_req[m].en) begin
        automatic int addr;
        automatic raw_word_t value;
        addr = int'(raw_req[m].addr);
        if (raw_req[m].we) begin
          raw_mem[m][addr] = raw_req[m].wdata & RAW_MASK;
        end else begin
          value = raw_mem[m].exists(addr) ? raw_mem[m][addr] : raw_init(m, addr) & RAW_MASK;
          value = (value | col_stuck1[m]) & ~col_stuck0[m];
          if (cell_stuck1[m].exists(addr)) value = value | cell_stuck1[m][addr];
          raw_rdata[m] <= value & RAW_MASK;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reference model, written from the specification
  // ---------------------------------------------------------------------------

  int geo_w[M];
  int geo_d[M];
  int geo_x[M];
  int geo_sc[M];
  int geo_sr[M];
  bit geo_mirror[M];

  cpn_repair_word_t ref_word[M];
  bit ref_modified[M];
  bit [MAX_SPARE_COLS-1:0] ref_pending[M];
  bit [MAX_SPARE_COLS-1:0] ref_aged[M];

  int errors = 0;
  longint cycle = 0;

  function automatic void fail(string what);
    errors++;
    if (errors <= 40) $display("ERROR [cycle %0d] %s", cycle, what);
  endfunction

  function automatic int log2(int value);
    int result = 0;
    while ((1 << result) < value) result++;
    return result;
  endfunction

  function automatic int raw_depth(int m);
    return geo_d[m] + geo_sr[m] * geo_x[m];
  endfunction

  function automatic int raw_width(int m);
    return geo_w[m] + geo_sc[m];
  endfunction

  // Spare column j steers writes
  function automatic bit col_writes(int m, int j);
    return j < geo_sc[m] && ref_word[m].col[j].en && int'(ref_word[m].col[j].io) < geo_w[m];
  endfunction

  // Spare column j steers reads
  function automatic bit col_reads(int m, int j);
    return col_writes(m, j) && !ref_pending[m][j];
  endfunction

  // Raw address of a logical row and column select after the row remap
  function automatic int remap(int m, int row, int colsel);
    for (int i = 0; i < geo_sr[m]; i++) begin
      if (ref_word[m].row[i].en && int'(ref_word[m].row[i].row) == row) begin
        return (geo_d[m] / geo_x[m] + i) * geo_x[m] + colsel;
      end
    end
    return row * geo_x[m] + colsel;
  endfunction

  function automatic raw_word_t steer_write(int m, mem_word_t data);
    raw_word_t raw = '0;
    for (int k = 0; k < geo_w[m]; k++) raw[k] = data[k];
    for (int j = 0; j < geo_sc[m]; j++) begin
      if (col_writes(m, j)) raw[geo_w[m]+j] = data[ref_word[m].col[j].io];
    end
    return raw;
  endfunction

  function automatic mem_word_t steer_read(int m, raw_word_t raw);
    mem_word_t data = '0;
    for (int k = 0; k < geo_w[m]; k++) begin
      data[k] = raw[k];
      for (int j = 0; j < geo_sc[m]; j++) begin
        if (col_reads(m, j) && int'(ref_word[m].col[j].io) == k) begin
          data[k] = raw[geo_w[m]+j];
          break;
        end
      end
    end
    return data;
  endfunction

  function automatic raw_word_t pattern(int m, cpn_bg_e bg, logic polarity, int row, int colsel,
                                        int ios);
    raw_word_t data = '0;
    for (int k = 0; k < ios; k++) begin
      int unsigned column;
      column  = cpn_phys_col(k, colsel, geo_x[m], geo_mirror[m]);
      data[k] = cpn_bg_bit(bg, polarity, row[0], column[0]);
    end
    return data;
  endfunction

  // Expected raw request of the functional port and of BIST
  function automatic cpn_raw_req_t expect_raw_req(int m);
    cpn_raw_req_t req = '0;
    if (bist_sel[m]) begin
      int addr;
      int limit;
      bit write;
      bit read;
      addr  = int'(bist_op[m].addr);
      limit = bist_raw[m] ? raw_depth(m) : geo_d[m];
      write = bist_op[m].valid && bist_op[m].we && addr < limit;
      read  = bist_op[m].valid && bist_op[m].re && !bist_op[m].we && addr < limit;
      if (write || read) begin
        int row = addr / geo_x[m];
        int colsel = addr % geo_x[m];
        req.en = 1'b1;
        req.we = write;
        if (bist_raw[m]) begin
          req.addr = RAW_ADDR_W'(addr);
          if (write)
            req.wdata = pattern(m, bist_op[m].bg, bist_op[m].polarity, row, colsel, raw_width(m));
        end else begin
          req.addr = RAW_ADDR_W'(remap(m, row, colsel));
          if (write) begin
            req.wdata = steer_write(
                m,
                mem_word_t'(pattern(
                    m, bist_op[m].bg, bist_op[m].polarity, row, colsel, geo_w[m]))
            );
          end
        end
      end
    end else if (func_req[m].en) begin
      int addr = int'(func_req[m].addr) % geo_d[m];
      req.en   = 1'b1;
      req.we   = func_req[m].we;
      req.addr = RAW_ADDR_W'(remap(m, addr / geo_x[m], addr % geo_x[m]));
      if (func_req[m].we) req.wdata = steer_write(m, func_req[m].wdata);
    end
    return req;
  endfunction

  // Execute one repair-bus operation on the model
  function automatic cpn_rb_rsp_t model_exec(int m, cpn_rb_req_t req, bit upset);
    cpn_rb_rsp_t result = '0;
    cpn_repair_word_t word_before = ref_word[m];
    logic [MAX_SPARE_COLS-1:0] pending_before = ref_pending[m];
    result.src = req.src;
    result.op = req.op;
    result.macro = req.macro;
    result.status = RB_OK;
    result.disagree = upset;
    case (req.op)
      RB_LOAD: begin
        ref_word[m] = req.word;
        ref_modified[m] = 0;
        ref_pending[m] = '0;
        ref_aged[m] = '0;
      end
      RB_RESTORE: begin
        if (bist_sel[m]) begin
          result.status = RB_ALREADY;
        end else if (!ref_modified[m]) begin
          ref_word[m] = req.word;
          ref_pending[m] = '0;
          ref_aged[m] = '0;
        end
      end
      RB_WRITE: begin
        ref_word[m] = req.word;
        ref_modified[m] = 1;
        ref_pending[m] = '0;
        ref_aged[m] = '0;
      end
      RB_ADD_COLUMN: begin
        bit owned = 0;
        int chosen = -1;
        for (int j = 0; j < geo_sc[m]; j++) begin
          if (ref_word[m].col[j].en && ref_word[m].col[j].io == req.io) owned = 1;
        end
        for (int j = geo_sc[m] - 1; j >= 0; j--) begin
          if (!ref_word[m].col[j].en && ref_word[m].col[j].io != 8'hFF) chosen = j;
        end
        if (owned) begin
          result.status = RB_ALREADY;
        end else if (int'(req.io) >= geo_w[m] || chosen < 0) begin
          result.status = RB_NO_SPARE;
        end else begin
          ref_word[m].col[chosen].en = 1'b1;
          ref_word[m].col[chosen].io = req.io;
          ref_pending[m][chosen] = 1;
          ref_aged[m][chosen] = 0;
          ref_modified[m] = 1;
        end
      end
      RB_COMMIT: begin
        for (int j = 0; j < MAX_SPARE_COLS; j++) begin
          if (ref_pending[m][j] && ref_aged[m][j]) begin
            ref_pending[m][j] = 0;
            ref_aged[m][j] = 0;
          end else if (ref_pending[m][j]) begin
            ref_aged[m][j] = 1;
          end
        end
      end
      default: ;
    endcase
    result.word = ref_word[m];
    result.modified = ref_modified[m];
    result.pending = ref_pending[m];
    result.aged = ref_aged[m];
    if (ref_word[m].col != word_before.col || ref_pending[m] != pending_before) begin
      ecc_settle[m] = ECC_SETTLE;
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Monitor
  // ---------------------------------------------------------------------------

  typedef struct {
    longint cycle;
    cpn_rb_req_t req;
  } grant_t;

  grant_t granted_q[$];
  cpn_rb_rsp_t expect_rsp[longint];
  cpn_rb_rsp_t rsp_log[RB_SOURCES][$];
  int rr_last;
  bit bus_running;
  bit upset_now[M];

  // Functional read tracking
  bit read_pending[M];
  bit read_known[M];
  mem_word_t read_expect[M];
  int read_addr[M];
  mem_word_t lmem[M][int];
  bit check_data[M];
  int data_checked[M];

  // BIST tracking
  bit bist_read_pending[M];
  bit bist_read_raw[M];
  int bist_read_addr[M];
  cpn_bg_e bist_read_bg[M];
  logic bist_read_pol[M];
  cpn_bist_fail_t bist_fail_expect[M];
  bit sticky_expect[M];
  int fails_seen[M];

  // ECC tracking
  localparam int ECC_SETTLE = 4;
  int ecc_settle[M];
  bit ecc_valid_expect[M];
  int ecc_col_expect[M];
  int ecc_lost_expect[M];

  int ack_seen;
  cpn_ack_evt_t ack_log[$];

  function automatic int ecc_column(int m, int addr, int bit_index);
    int io = bit_index;
    for (int j = 0; j < geo_sc[m]; j++) begin
      if (col_reads(m, j) && int'(ref_word[m].col[j].io) == bit_index) begin
        io = geo_w[m] + j;
        break;
      end
    end
    return int'(cpn_phys_col(io, addr % geo_x[m], geo_x[m], geo_mirror[m]));
  endfunction

  always @(posedge clk) begin : monitor
    if (rst_n) begin
      automatic cpn_rb_req_t exec_req[M];
      automatic bit exec_valid[M];
      automatic int grants;
      automatic int expect_grant;
      cycle++;
      if (cycle > WATCHDOG) begin
        $display("FAIL watchdog after %0d cycles", cycle);
        $fatal(1, "watchdog");
      end

      // Check round robin and the repair_ready gate
      expect_grant = -1;
      for (int offset = 1; offset <= RB_SOURCES; offset++) begin
        automatic int s = (rr_last + offset) % RB_SOURCES;
        if (expect_grant < 0 && bus_running && src_valid[s] &&
            (repair_ready || s == int'(RB_SRC_LOADER))) begin
          expect_grant = s;
        end
      end
      grants = 0;
      for (int s = 0; s < RB_SOURCES; s++) begin
        if (src_valid[s] && src_ready[s]) begin
          grants++;
          if (s != expect_grant)
            fail($sformatf("grant to source %0d, expected %0d", s, expect_grant));
          granted_q.push_back('{cycle: cycle, req: src_req[s]});
          rr_last = s;
          if (int'(src_req[s].macro) >= M) begin
            automatic cpn_rb_rsp_t none = '0;
            none.src = src_req[s].src;
            none.op = src_req[s].op;
            none.macro = src_req[s].macro;
            none.status = RB_NO_MACRO;
            expect_rsp[cycle+longint'(RB_LATENCY)] = none;
            void'(granted_q.pop_back());
          end
        end
      end
      if (grants == 0 && expect_grant >= 0) fail($sformatf("source %0d not granted", expect_grant));

      // Requests reach their wrapper in grant order at the stated latency
      for (int m = 0; m < M; m++) begin
        exec_valid[m] = wrap_req_valid[m];
        if (wrap_req_valid[m]) begin
          exec_req[m] = wrap_req[m];
          if (granted_q.size() == 0) begin
            fail($sformatf("macro %0d request without a grant", m));
          end else begin
            automatic grant_t head = granted_q.pop_front();
            if (head.req != wrap_req[m] || int'(head.req.macro) != m) begin
              fail($sformatf("macro %0d got a request out of grant order", m));
            end
            if (head.cycle + 1 + longint'(LEVELS) != cycle) begin
              fail($sformatf("macro %0d request after %0d cycles", m, cycle - head.cycle));
            end
          end
        end
      end

      // Responses
      if (rsp_valid) begin
        if (!expect_rsp.exists(cycle)) begin
          fail("unexpected response");
        end else begin
          if (rsp != expect_rsp[cycle]) begin
            fail($sformatf("response %p, expected %p", rsp, expect_rsp[cycle]));
          end
          expect_rsp.delete(cycle);
        end
        rsp_log[rsp.src].push_back(rsp);
      end else if (expect_rsp.exists(cycle)) begin
        fail("missing response");
        expect_rsp.delete(cycle);
      end

      if (ack_valid && ack_ready) ack_log.push_back(ack);

      for (int m = 0; m < M; m++) begin
        automatic cpn_raw_req_t want;

        // Voted word and raw request
        if (repair_word[m] != ref_word[m]) begin
          fail($sformatf("macro %0d repair word %h, expected %h", m, repair_word[m], ref_word[m]));
        end
        if (bist_active[m] != bist_sel[m]) fail($sformatf("macro %0d bist_active", m));
        want = expect_raw_req(m);
        if (raw_req[m] != want) begin
          fail($sformatf("macro %0d raw request %p, expected %p", m, raw_req[m], want));
        end

        // Functional read data one cycle after the request
        if (read_pending[m]) begin
          automatic mem_word_t want_data = steer_read(m, raw_rdata[m]);
          if (func_rdata[m] != want_data) begin
            fail($sformatf(
                 "macro %0d read data %h, expected steering %h", m, func_rdata[m], want_data));
          end
          if (check_data[m] && read_known[m]) begin
            data_checked[m]++;
            if (func_rdata[m] != read_expect[m]) begin
              fail($sformatf(
                   "macro %0d addr %0d read %h, written %h",
                   m,
                   read_addr[m],
                   func_rdata[m],
                   read_expect[m]
                   ));
            end
          end
        end
        read_pending[m] = 0;
        if (!bist_sel[m] && func_req[m].en) begin
          automatic int addr = int'(func_req[m].addr) % geo_d[m];
          if (func_req[m].we) begin
            lmem[m][addr] = func_req[m].wdata & mem_word_t'({MAX_MEM_WIDTH{1'b1}} >>
                                                           (MAX_MEM_WIDTH - geo_w[m]));
          end else begin
            read_pending[m] = 1;
            read_addr[m] = addr;
            read_known[m] = lmem[m].exists(addr);
            if (read_known[m]) read_expect[m] = lmem[m][addr];
          end
        end

        // BIST fail report and sticky
        if (bist_fail[m] != bist_fail_expect[m]) begin
          fail($sformatf("macro %0d bist_fail %p, expected %p", m, bist_fail[m], bist_fail_expect[m]
               ));
        end
        if (bist_fail[m].valid) fails_seen[m]++;
        if (bist_sticky[m] != sticky_expect[m]) fail($sformatf("macro %0d sticky", m));
        bist_fail_expect[m] = '0;
        if (bist_read_pending[m]) begin
          automatic raw_word_t got;
          automatic raw_word_t want_bits;
          automatic int row = bist_read_addr[m] / geo_x[m];
          automatic int colsel = bist_read_addr[m] % geo_x[m];
          if (bist_read_raw[m]) begin
            got = raw_rdata[m];
            want_bits = pattern(m, bist_read_bg[m], bist_read_pol[m], row, colsel, raw_width(m));
          end else begin
            got = raw_word_t'(steer_read(m, raw_rdata[m]));
            want_bits = pattern(m, bist_read_bg[m], bist_read_pol[m], row, colsel, geo_w[m]);
          end
          if (got != want_bits) begin
            bist_fail_expect[m].valid = 1'b1;
            bist_fail_expect[m].row = (ROW_ADDR_W + 1)'(row);
            bist_fail_expect[m].colsel = 4'(colsel);
            bist_fail_expect[m].io_fail = got ^ want_bits;
          end
        end
        sticky_expect[m] = (sticky_expect[m] && !bist_clear[m]) || bist_fail_expect[m].valid;
        bist_read_pending[m] = 0;
        if (bist_sel[m] && want.en && !want.we) begin
          bist_read_pending[m] = 1;
          bist_read_raw[m] = bist_raw[m];
          bist_read_addr[m] = int'(bist_op[m].addr);
          bist_read_bg[m] = bist_op[m].bg;
          bist_read_pol[m] = bist_op[m].polarity;
        end

        // ECC holding register
        if (ecc_phys_valid[m] != ecc_valid_expect[m] ||
            (ecc_valid_expect[m] && int'(ecc_phys_col[m]) != ecc_col_expect[m]) ||
            int'(ecc_lost[m]) != ecc_lost_expect[m]) begin
          fail($sformatf(
               "macro %0d ECC valid %0d col %0d lost %0d, expected %0d %0d %0d",
               m,
               ecc_phys_valid[m],
               ecc_phys_col[m],
               ecc_lost[m],
               ecc_valid_expect[m],
               ecc_col_expect[m],
               ecc_lost_expect[m]
               ));
        end
        begin
          automatic bit take = ecc_valid_expect[m] && ecc_phys_ready[m];
          automatic bit accept = ecc_event[m].valid && int'(ecc_event[m].bit_index) < geo_w[m];
          if (accept && ecc_settle[m] != 0) begin
            if (take) ecc_valid_expect[m] = 0;
            if (ecc_lost_expect[m] < 255) ecc_lost_expect[m]++;
          end else if (accept && (!ecc_valid_expect[m] || take)) begin
            ecc_valid_expect[m] = 1;
            ecc_col_expect[m] =
                ecc_column(m, int'(ecc_event[m].addr), int'(ecc_event[m].bit_index));
          end else begin
            if (take) ecc_valid_expect[m] = 0;
            if (accept && ecc_lost_expect[m] < 255) ecc_lost_expect[m]++;
          end
          if (ecc_settle[m] != 0) ecc_settle[m]--;
        end
      end

      bus_running = 1;

      // Apply the operations executed in this cycle
      for (int m = 0; m < M; m++) begin
        if (exec_valid[m]) begin
          expect_rsp[cycle+longint'(RB_LATENCY-1-LEVELS)] =
              model_exec(m, exec_req[m], upset_now[m]);
        end
        upset_now[m] = 0;
      end
    end
  end

  // Reset clears the repair state and everything in flight
  always @(negedge rst_n) model_reset();

  function automatic void model_reset();
    for (int m = 0; m < M; m++) begin
      ref_word[m] = '0;
      ref_modified[m] = 0;
      ref_pending[m] = '0;
      ref_aged[m] = '0;
      read_pending[m] = 0;
      bist_read_pending[m] = 0;
      bist_fail_expect[m] = '0;
      sticky_expect[m] = 0;
      ecc_valid_expect[m] = 0;
      ecc_lost_expect[m] = 0;
      ecc_settle[m] = 0;
      lmem[m].delete();
    end
    granted_q.delete();
    expect_rsp.delete();
    for (int s = 0; s < RB_SOURCES; s++) rsp_log[s].delete();
    ack_log.delete();
    rr_last = RB_SOURCES - 1;
    bus_running = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  int case_errors;
  string case_name;
  int cases_passed = 0;
  int cases_failed = 0;

  task automatic begin_case(string name);
    case_name   = name;
    case_errors = errors;
    $display("---- %s", name);
  endtask

  task automatic end_case();
    if (errors == case_errors) begin
      $display("PASS %s", case_name);
      cases_passed++;
    end else begin
      $display("FAIL %s (%0d errors)", case_name, errors - case_errors);
      cases_failed++;
    end
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  // One repair-bus operation from a testbench source, waiting for its answer
  task automatic rb_op(cpn_rb_src_e src, cpn_rb_op_e op, int macro, int io, cpn_repair_word_t word,
                       output cpn_rb_rsp_t answer);
    @(negedge clk);
    tb_src_req[src] = '{
        op: op,
        src: src,
        macro: MACRO_W'(macro),
        io: IO_INDEX_W'(io),
        word: word
    };
    tb_src_valid[src] = 1'b1;
    do @(posedge clk); while (!src_ready[src]);
    @(negedge clk);
    tb_src_valid[src] = 1'b0;
    while (rsp_log[src].size() == 0) @(negedge clk);
    answer = rsp_log[src].pop_front();
  endtask

  task automatic rb_expect(cpn_rb_src_e src, cpn_rb_op_e op, int macro, int io,
                           cpn_repair_word_t word, cpn_rb_status_e status);
    cpn_rb_rsp_t answer;
    rb_op(src, op, macro, io, word, answer);
    if (answer.status != status) begin
      fail($sformatf(
           "%s macro %0d io %0d answered %s, expected %s",
           op.name(),
           macro,
           io,
           answer.status.name(),
           status.name()
           ));
    end
  endtask

  // A REPAIR packet through the writer
  task automatic send_repair(int macros[$], cpn_repair_word_t words[$], bit ack_req, int seq);
    cpn_pkt_desc_t desc;
    int length = 3 * macros.size();
    desc = '{
        ptype: PKT_REPAIR,
        src: SRC_PORT,
        ack_req: ack_req,
        length: LEN_W'(length),
        seq: SEQ_W'(seq)
    };
    for (int i = 0; i < (length == 0 ? 1 : length); i++) begin
      @(negedge clk);
      pkt_valid = 1'b1;
      pkt.desc  = desc;
      pkt.sop   = (i == 0);
      pkt.eop   = (i == length - 1) || length == 0;
      pkt.empty = (length == 0);
      case (i % 3)
        0: pkt.data = length == 0 ? '0 : 32'(macros[i/3]);
        1: pkt.data = words[i/3][31:0];
        default: pkt.data = words[i/3][63:32];
      endcase
      do @(posedge clk); while (!pkt_ready && rst_n);
      if (!rst_n) break;
    end
    @(negedge clk);
    pkt_valid = 1'b0;
  endtask

  task automatic expect_ack(int written, int skipped, int seq);
    int waited = 0;
    while (ack_log.size() == 0 && waited < 200) begin
      @(negedge clk);
      waited++;
    end
    if (ack_log.size() == 0) begin
      fail("no ACK from the writer");
    end else begin
      cpn_ack_evt_t got = ack_log.pop_front();
      if (int'(got.count_written) != written || int'(got.count_skipped) != skipped ||
          int'(got.desc.seq) != seq || got.error || got.desc.ptype != PKT_REPAIR) begin
        fail($sformatf(
             "ACK %p, expected written %0d skipped %0d seq %0d", got, written, skipped, seq));
      end
    end
  endtask

  bit stop_traffic = 0;

  // Addresses that traffic favours, so reads mostly find written words
  int hot[M][$];

  task automatic set_hot(int m, int rows[$]);
    hot[m].delete();
    for (int i = 0; i < 256; i++) hot[m].push_back($urandom_range(geo_d[m] - 1));
    foreach (rows[i]) begin
      for (int c = 0; c < geo_x[m]; c++) hot[m].push_back(rows[i] * geo_x[m] + c);
    end
  endtask

  task automatic fill_hot(int m);
    for (int i = 0; i < hot[m].size(); i++) begin
      @(negedge clk);
      func_req[m] = '0;
      func_req[m].en = 1'b1;
      func_req[m].we = 1'b1;
      func_req[m].addr = MEM_ADDR_W'(hot[m][i]);
      func_req[m].wdata = {$urandom, $urandom, $urandom, $urandom, $urandom};
    end
    @(negedge clk);
    func_req[m] = '0;
  endtask

  // Random functional traffic, optionally rewriting every word in order
  task automatic traffic(int m, int cycles, int write_percent, bit scrub);
    int scrub_addr = 0;
    int n = 0;
    while ((n < cycles || (scrub && scrub_addr < geo_d[m])) && !stop_traffic) begin
      @(negedge clk);
      func_req[m] = '0;
      if (scrub && scrub_addr < geo_d[m] && n % 2 == 0) begin
        func_req[m].en = 1'b1;
        func_req[m].we = 1'b1;
        func_req[m].addr = MEM_ADDR_W'(scrub_addr);
        func_req[m].wdata = lmem[m].exists(scrub_addr) ?
            lmem[m][scrub_addr] : {$urandom, $urandom, $urandom, $urandom, $urandom};
        scrub_addr++;
      end else if ($urandom_range(99) < 80) begin
        automatic int addr = $urandom_range(geo_d[m] - 1);
        if (hot[m].size() != 0 && $urandom_range(9) != 0)
          addr = hot[m][$urandom_range(hot[m].size()-1)];
        if ($urandom_range(9) == 0) addr = addr + geo_d[m] * $urandom_range(3);
        func_req[m].en = 1'b1;
        func_req[m].we = $urandom_range(99) < write_percent;
        func_req[m].addr = MEM_ADDR_W'(addr);
        func_req[m].wdata = {$urandom, $urandom, $urandom, $urandom, $urandom};
      end
      n++;
    end
    @(negedge clk);
    func_req[m] = '0;
  endtask

  // Read every word once
  task automatic sweep_read(int m);
    for (int addr = 0; addr < geo_d[m]; addr++) begin
      @(negedge clk);
      func_req[m] = '0;
      func_req[m].en = 1'b1;
      func_req[m].addr = MEM_ADDR_W'(addr);
    end
    @(negedge clk);
    func_req[m] = '0;
  endtask

  // Write every word once
  task automatic fill(int m);
    for (int addr = 0; addr < geo_d[m]; addr++) begin
      @(negedge clk);
      func_req[m] = '0;
      func_req[m].en = 1'b1;
      func_req[m].we = 1'b1;
      func_req[m].addr = MEM_ADDR_W'(addr);
      func_req[m].wdata = {$urandom, $urandom, $urandom, $urandom, $urandom};
    end
    @(negedge clk);
    func_req[m] = '0;
  endtask

  // One March-like pass over a set of macros: write then read every address
  task automatic bist_pass(bit [M-1:0] macros, bit raw, cpn_bg_e bg, logic polarity, bit write,
                           int depth, bit with_func);
    for (int m = 0; m < M; m++) begin
      if (macros[m]) begin
        bist_sel[m] = 1'b1;
        bist_raw[m] = raw;
      end
    end
    for (int addr = 0; addr < depth; addr++) begin
      @(negedge clk);
      for (int m = 0; m < M; m++) begin
        if (macros[m]) begin
          bist_op[m] = '{
              valid: 1'b1,
              we: write,
              re: !write,
              addr: RAW_ADDR_W'(addr),
              bg: bg,
              polarity: polarity
          };
          if (with_func) begin
            func_req[m].en = 1'b1;
            func_req[m].we = $urandom_range(1);
            func_req[m].addr = MEM_ADDR_W'($urandom);
            func_req[m].wdata = {$urandom, $urandom, $urandom, $urandom, $urandom};
          end
        end
      end
    end
    @(negedge clk);
    for (int m = 0; m < M; m++) begin
      bist_op[m]  = '0;
      func_req[m] = '0;
    end
    wait_cycles(3);
  endtask

  task automatic bist_release();
    @(negedge clk);
    for (int m = 0; m < M; m++) begin
      bist_sel[m] = 1'b0;
      bist_raw[m] = 1'b0;
    end
  endtask

  // Flip bits of one copy of a voted register of macro 2 for less than a cycle.
  // The forced values are static because force takes no automatic operand.
  cpn_repair_word_t upset_value;
  logic [2*MAX_SPARE_COLS-1:0] upset_state;
  logic upset_flag;

  task automatic upset(int which, cpn_repair_word_t flip, bit wait_edge);
    if (wait_edge) @(negedge clk);
    upset_now[2] = 1;
    case (which)
      0: begin
        upset_value = g_mac[2].u_wrap.u_word_reg.copy_a ^ flip;
        force g_mac[2].u_wrap.u_word_reg.copy_a = upset_value;
        #1 release g_mac[2].u_wrap.u_word_reg.copy_a;
      end
      1: begin
        upset_value = g_mac[2].u_wrap.u_word_reg.copy_b ^ flip;
        force g_mac[2].u_wrap.u_word_reg.copy_b = upset_value;
        #1 release g_mac[2].u_wrap.u_word_reg.copy_b;
      end
      2: begin
        upset_value = g_mac[2].u_wrap.u_word_reg.copy_c ^ flip;
        force g_mac[2].u_wrap.u_word_reg.copy_c = upset_value;
        #1 release g_mac[2].u_wrap.u_word_reg.copy_c;
      end
      3: begin
        upset_flag = !g_mac[2].u_wrap.u_modified_reg.copy_a;
        force g_mac[2].u_wrap.u_modified_reg.copy_b = upset_flag;
        #1 release g_mac[2].u_wrap.u_modified_reg.copy_b;
      end
      default: begin
        upset_state = g_mac[2].u_wrap.u_state_reg.copy_c ^ flip[2*MAX_SPARE_COLS-1:0];
        force g_mac[2].u_wrap.u_state_reg.copy_c = upset_state;
        #1 release g_mac[2].u_wrap.u_state_reg.copy_c;
      end
    endcase
  endtask

  function automatic bit copies_agree();
    return g_mac[2].u_wrap.u_word_reg.copy_a == g_mac[2].u_wrap.u_word_reg.copy_b &&
        g_mac[2].u_wrap.u_word_reg.copy_b == g_mac[2].u_wrap.u_word_reg.copy_c &&
        g_mac[2].u_wrap.u_modified_reg.copy_a == g_mac[2].u_wrap.u_modified_reg.copy_b &&
        g_mac[2].u_wrap.u_modified_reg.copy_b == g_mac[2].u_wrap.u_modified_reg.copy_c &&
        g_mac[2].u_wrap.u_state_reg.copy_a == g_mac[2].u_wrap.u_state_reg.copy_b &&
        g_mac[2].u_wrap.u_state_reg.copy_b == g_mac[2].u_wrap.u_state_reg.copy_c;
  endfunction

  // Empty lists for arguments that take a queue
  int no_list[$];
  cpn_repair_word_t no_words[$];

  function automatic cpn_repair_word_t word_of(int cols[$], int rows[$]);
    cpn_repair_word_t word = '0;
    foreach (cols[j]) begin
      if (cols[j] >= 0) begin
        word.col[j].en = 1'b1;
        word.col[j].io = IO_INDEX_W'(cols[j]);
      end else if (cols[j] == -2) begin
        word.col[j].io = IO_BAD_SPARE;
      end
    end
    foreach (rows[i]) begin
      if (rows[i] >= 0) begin
        word.row[i].en  = 1'b1;
        word.row[i].row = ROW_ADDR_W'(rows[i]);
      end
    end
    return word;
  endfunction

  `include "tb_mem_cases.svh"

  initial begin
    for (int m = 0; m < M; m++) begin
      automatic cpn_geom_t geom = cpn_macro_geom(CFG, m);
      geo_w[m] = int'(geom.width);
      geo_d[m] = int'(geom.depth);
      geo_x[m] = int'(geom.col_mux);
      geo_sc[m] = int'(geom.spare_cols);
      geo_sr[m] = int'(geom.spare_rows);
      geo_mirror[m] = geom.mirror;
      ref_word[m] = '0;
      set_hot(m, no_list);
      bist_op[m] = '0;
      bist_sel[m] = 1'b0;
      bist_raw[m] = 1'b0;
      bist_clear[m] = 1'b0;
      func_req[m] = '0;
      ecc_event[m] = '0;
      ecc_phys_ready[m] = 1'b0;
      col_stuck1[m] = '0;
      col_stuck0[m] = '0;
      raw_rdata[m] = '0;
    end
    for (int s = 0; s < RB_SOURCES; s++) begin
      tb_src_valid[s] = 1'b0;
      tb_src_req[s]   = '0;
    end
    model_reset();
    for (int m = 0; m < M; m++) begin
      check_data[m] = 0;
      fails_seen[m] = 0;
      data_checked[m] = 0;
      upset_now[m] = 0;
    end
    repair_ready = 1'b0;
    pkt_valid = 1'b0;
    pkt = '0;
    ack_ready = 1'b1;
    begin
      automatic int seed = 7;
      void'($value$plusargs("seed=%d", seed));
      void'($urandom(seed));
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    run_cases();
    $display("%0d passed, %0d failed", cases_passed, cases_failed);
    if (cases_failed != 0 || errors != 0) $fatal(1, "tb_mem failed");
    $finish;
  end

endmodule
