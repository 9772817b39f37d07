// Repair scrub pass control

module cpn_repair_scrub
  import cpn_pkg::*;
#(
    parameter cpn_cfg_t CFG = CPN_CFG_DEFAULT,
    localparam int IMAGE_DEPTH = (CFG.num_macros > 1) ? CFG.num_macros : 2,
    localparam int IMAGE_ADDR_W = $clog2(IMAGE_DEPTH)
) (
    input  logic                           clk,
    // Assertions read the reset in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                           rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                           repair_ready,
    input  logic        [            31:0] interval,
    input  logic                           interval_lowered,
    output logic                           read_start,
    input  logic                           image_valid,
    input  logic                           image_clean,
    output logic                           ram_en,
    output logic        [IMAGE_ADDR_W-1:0] ram_addr,
    input  logic        [            63:0] ram_data,
    output logic                           rb_valid,
    input  logic                           rb_ready,
    output cpn_rb_req_t                    rb_req,
    input  logic                           rb_rsp_valid,
    input  cpn_rb_rsp_t                    rb_rsp,
    output logic                           busy,
    output logic                           pass_end,
    output logic                           pass_bad,
    output logic                           restored,
    output logic        [     MACRO_W-1:0] restored_macro
);

  localparam int M = int'(CFG.num_macros);
  localparam int INDEX_W = MACRO_W + 1;
  // Size the credit to the READ round trip. A READ stays open for the bus
  // latency and two cycles more, one is sent a cycle and none while a RESTORE
  // waits, so only the RESTORE pushed as a READ leaves adds to the open READs.
  localparam int RB_LATENCY = 3 + 2 * ((M <= 8) ? 0 : (M <= 64) ? 1 : 2);
  localparam int RESTORE_DEPTH = RB_LATENCY + 3;
  localparam int RESTORE_COUNT_W = $clog2(RESTORE_DEPTH + 1);

  typedef enum logic [2:0] {
    PASS_WAIT    = 3'd0,
    PASS_READ    = 3'd1,
    PASS_COMPARE = 3'd2,
    PASS_COMMIT  = 3'd3,
    PASS_DRAIN   = 3'd4
  } pass_e;

  typedef struct packed {
    logic [MACRO_W-1:0] macro;
    cpn_repair_word_t   word;
  } restore_t;

  pass_e                                  state;
  logic             [               31:0] idle_count;
  logic                                   due;
  logic                                   image_bad;

  // Request issue
  logic             [        INDEX_W-1:0] read_index;
  logic             [        INDEX_W-1:0] commit_index;
  logic             [RESTORE_COUNT_W-1:0] reads_open;
  logic                                   out_free;
  logic                                   load_restore;
  logic                                   load_read;
  logic                                   load_commit;
  logic                                   reads_left;
  logic                                   commits_left;
  logic                                   compare_done;

  // Compare pipeline
  logic                                   read_answer;
  logic                                   compare_valid;
  logic             [        MACRO_W-1:0] compare_macro;
  cpn_repair_word_t                       compare_word;
  logic                                   compare_modified;
  logic                                   compare_push;
  logic                                   restore_ready;
  logic                                   restore_valid;
  restore_t                               restore_head;
  restore_t                               restore_entry;
  logic             [RESTORE_COUNT_W-1:0] restore_count;
  logic                                   last_commit_answer;

  // Count idle cycles from the boot load, the last pass or a lowered interval
  assign due = interval != '0 && idle_count >= interval;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_count <= '0;
    end else if (!repair_ready || state != PASS_WAIT || interval_lowered) begin
      idle_count <= '0;
    end else if (idle_count != '1) begin
      idle_count <= idle_count + 1'b1;
    end
  end

  // Pass sequence
  assign reads_left = read_index != INDEX_W'(M);
  assign commits_left = commit_index != INDEX_W'(M);
  assign compare_done = !reads_left && reads_open == '0 && !restore_valid;
  assign last_commit_answer = rb_rsp_valid && rb_rsp.src == RB_SRC_LOADER &&
      rb_rsp.op == RB_COMMIT && rb_rsp.macro == MACRO_W'(M - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state      <= PASS_WAIT;
      busy       <= 1'b0;
      read_start <= 1'b0;
      image_bad  <= 1'b0;
      pass_end   <= 1'b0;
      pass_bad   <= 1'b0;
    end else begin
      read_start <= 1'b0;
      pass_end   <= 1'b0;
      case (state)
        PASS_WAIT: begin
          if (repair_ready && due) begin
            state      <= PASS_READ;
            busy       <= 1'b1;
            read_start <= 1'b1;
          end
        end
        PASS_READ: begin
          if (image_valid) begin
            image_bad <= !image_clean;
            state     <= image_clean ? PASS_COMPARE : PASS_COMMIT;
          end
        end
        PASS_COMPARE: begin
          if (compare_done) state <= PASS_COMMIT;
        end
        PASS_COMMIT: begin
          if (!commits_left) state <= PASS_DRAIN;
        end
        PASS_DRAIN: begin
          if (last_commit_answer) begin
            state    <= PASS_WAIT;
            busy     <= 1'b0;
            pass_end <= 1'b1;
            pass_bad <= image_bad;
          end
        end
        default: state <= PASS_WAIT;
      endcase
    end
  end

  // Load the request register: a waiting RESTORE, then the next READ, then COMMITs
  assign out_free = !rb_valid || rb_ready;
  assign load_restore = out_free && restore_valid;
  assign load_read = out_free && !restore_valid && state == PASS_COMPARE && reads_left &&
      (32'(reads_open) + 32'(restore_count)) < RESTORE_DEPTH;
  assign load_commit = out_free && state == PASS_COMMIT && commits_left;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rb_valid     <= 1'b0;
      rb_req       <= '0;
      read_index   <= '0;
      commit_index <= '0;
    end else begin
      if (out_free) rb_valid <= load_restore || load_read || load_commit;
      if (load_restore) begin
        rb_req <= '{
            op: RB_RESTORE,
            src: RB_SRC_LOADER,
            macro: restore_head.macro,
            io: '0,
            word: restore_head.word
        };
      end else if (load_read) begin
        rb_req <= '{
            op: RB_READ,
            src: RB_SRC_LOADER,
            macro: MACRO_W'(read_index),
            io: '0,
            word: '0
        };
      end else if (load_commit) begin
        rb_req <= '{
            op: RB_COMMIT,
            src: RB_SRC_LOADER,
            macro: MACRO_W'(commit_index),
            io: '0,
            word: '0
        };
      end
      if (load_read) read_index <= read_index + 1'b1;
      if (load_commit) commit_index <= commit_index + 1'b1;
      if (state == PASS_WAIT) begin
        read_index   <= '0;
        commit_index <= '0;
      end
    end
  end

  // Count READs whose compare is still to come
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reads_open <= '0;
    else reads_open <= reads_open + RESTORE_COUNT_W'(load_read) - RESTORE_COUNT_W'(compare_valid);
  end

  // Read the image word of each answered READ
  assign read_answer = rb_rsp_valid && rb_rsp.src == RB_SRC_LOADER && rb_rsp.op == RB_READ;
  assign ram_en = read_answer;
  assign ram_addr = rb_rsp.macro[IMAGE_ADDR_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compare_valid <= 1'b0;
      compare_macro <= '0;
      compare_word <= '0;
      compare_modified <= 1'b0;
    end else begin
      compare_valid <= read_answer;
      if (read_answer) begin
        compare_macro <= rb_rsp.macro;
        compare_word <= rb_rsp.word;
        compare_modified <= rb_rsp.modified;
      end
    end
  end

  // Queue a RESTORE for an unmodified macro whose word differs
  assign compare_push  = compare_valid && !compare_modified && ram_data != compare_word;
  assign restore_entry = '{macro: compare_macro, word: ram_data};

  cpn_fifo #(
      .T(restore_t),
      .DEPTH(RESTORE_DEPTH)
  ) u_restore_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(compare_push),
      .in_ready(restore_ready),
      .in_data(restore_entry),
      .out_valid(restore_valid),
      .out_ready(load_restore),
      .out_data(restore_head),
      .count(restore_count)
  );

  // Report every RESTORE that found modified clear
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restored <= 1'b0;
      restored_macro <= '0;
    end else begin
      restored <= rb_rsp_valid && rb_rsp.src == RB_SRC_LOADER && rb_rsp.op == RB_RESTORE &&
          rb_rsp.status == RB_OK && !rb_rsp.modified;
      if (rb_rsp_valid && rb_rsp.src == RB_SRC_LOADER && rb_rsp.op == RB_RESTORE) begin
        restored_macro <= rb_rsp.macro;
      end
    end
  end

  // Response fields the scrub has no use for
  logic unused;
  assign unused = ^{rb_rsp.disagree, rb_rsp.pending, rb_rsp.aged};

  // Handshakes
  assert property (@(posedge clk) disable iff (!rst_n) rb_valid && !rb_ready |=>
      rb_valid && $stable(
      rb_req
  ))
  else $error("cpn_repair_scrub: request withdrawn or changed");
  assert property (@(posedge clk) disable iff (!rst_n) compare_push |-> restore_ready)
  else $error("cpn_repair_scrub: RESTORE queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n) rb_valid |-> repair_ready)
  else $error("cpn_repair_scrub: request before the boot load ended");

  // Pass order
  assert property (@(posedge clk) disable iff (!rst_n) read_start |-> busy)
  else $error("cpn_repair_scrub: pass started without busy");
  assert property (@(posedge clk) disable iff (!rst_n) image_valid |-> state == PASS_READ)
  else $error("cpn_repair_scrub: image verdict outside the read step");
  assert property (@(posedge clk) disable iff (!rst_n) rb_valid && rb_req.op == RB_READ |->
      state == PASS_COMPARE)
  else $error("cpn_repair_scrub: READ outside the compare step");
  assert property (@(posedge clk) disable iff (!rst_n) load_commit |->
      reads_open == '0 && !restore_valid && (!rb_valid || rb_req.op != RB_RESTORE || rb_ready))
  else $error("cpn_repair_scrub: COMMIT before every RESTORE was granted");
  assert property (@(posedge clk) disable iff (!rst_n) busy == (state != PASS_WAIT))
  else $error("cpn_repair_scrub: busy out of step with the pass");

  // Nothing lost or counted twice
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(reads_open) + 32'(restore_count) <= RESTORE_DEPTH)
  else $error("cpn_repair_scrub: more READs open than the RESTORE queue holds");
  assert property (@(posedge clk) disable iff (!rst_n) compare_valid |-> reads_open != '0)
  else $error("cpn_repair_scrub: READ answer without an open READ");
  assert property (@(posedge clk) disable iff (!rst_n) restored |-> $past(
      state inside {PASS_COMPARE, PASS_COMMIT, PASS_DRAIN}
  ))
  else $error("cpn_repair_scrub: RESTORE answered outside a pass");

endmodule
