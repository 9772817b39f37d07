// OTP repair loader

module cpn_repair_loader
  import cpn_pkg::*;
  import cpn_rs_pkg::*;
#(
    parameter cpn_cfg_t CFG = CPN_CFG_DEFAULT,
    localparam int OTP_ADDR_W = 11
) (
    input  logic                         clk,
    // Assertions read the reset in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                         rst_n,
    /* verilator lint_on SYNCASYNCNET */
    output logic                         otp_req_valid,
    input  logic                         otp_req_ready,
    output logic        [OTP_ADDR_W-1:0] otp_req_addr,
    input  logic                         otp_rsp_valid,
    input  logic        [    WORD_W-1:0] otp_rsp_data,
    output logic                         rb_valid,
    input  logic                         rb_ready,
    output cpn_rb_req_t                  rb_req,
    input  logic                         rb_rsp_valid,
    input  cpn_rb_rsp_t                  rb_rsp,
    output logic                         repair_ready,
    output logic        [           1:0] boot_status,
    output logic                         uncorrectable,
    input  logic        [          31:0] scrub_interval,
    input  logic                         scrub_interval_lowered,
    output logic                         image_applied,
    output logic                         scrub_busy,
    output logic                         scrub_pass_end,
    output logic                         scrub_pass_bad,
    output logic                         scrub_restored,
    output logic        [   MACRO_W-1:0] scrub_restored_macro
);

  // Image layout
  localparam int M = int'(CFG.num_macros);
  localparam int RS_T = RS_MAX_T;
  localparam int CW_DATA = int'(cpn_rs_data_words(RS_T));
  localparam int CW_PARITY = int'(cpn_rs_parity_words(RS_T));
  localparam int HEADER_WORDS = 2;
  localparam int PAYLOAD_WORDS = 2 * M;
  localparam int BODY_WORDS = PAYLOAD_WORDS + 1;
  localparam int CODEWORDS = (BODY_WORDS + CW_DATA - 1) / CW_DATA;
  localparam int IMAGE_WORDS = HEADER_WORDS + BODY_WORDS + CODEWORDS * CW_PARITY;

  // Buffers and counters
  localparam int RSP_DEPTH = 8;
  localparam int RSP_COUNT_W = $clog2(RSP_DEPTH + 1);
  localparam int RSP_BOUND = 1;
  localparam int LOAD_DEPTH = 4;
  localparam int LOAD_BOUND = 1;
  localparam int LOAD_COUNT_W = $clog2(LOAD_DEPTH + 1);
  localparam int BODY_W = LEN_W + 1;
  localparam int CW_LEFT_W = RS_WORDS_W + 1;
  localparam int IMAGE_DEPTH = (M > 1) ? M : 2;
  localparam int IMAGE_ADDR_W = $clog2(IMAGE_DEPTH);
  localparam int LOAD_INDEX_W = MACRO_W + 1;
  localparam bit IS_FLIGHT = CFG.build == BUILD_FLIGHT;

  localparam logic [1:0] BOOT_RUNNING = 2'd0;
  localparam logic [1:0] BOOT_CLEAN = 2'd1;
  localparam logic [1:0] BOOT_BAD = 2'd2;

  // Header that the CRC-32 covers, built from constants
  function automatic cpn_hdr_t image_header();
    cpn_hdr_t header;
    header = '0;
    header.sync = SYNC_BYTE;
    header.ptype = PKT_REPAIR;
    header.rs = 1'b1;
    header.t_minus1 = 4'(RS_T - 1);
    header.ack_req = 1'b0;
    header.length = LEN_W'(PAYLOAD_WORDS);
    header.seq = '0;
    header.crc8 = cpn_crc8(header[63:8]);
    return header;
  endfunction

  localparam cpn_hdr_t IMAGE_HEADER = image_header();

  typedef enum logic [1:0] {
    PHASE_READ  = 2'd0,
    PHASE_APPLY = 2'd1,
    PHASE_WAIT  = 2'd2,
    PHASE_DONE  = 2'd3
  } phase_e;

  typedef enum logic [1:0] {
    CRC_HEADER0 = 2'd0,
    CRC_HEADER1 = 2'd1,
    CRC_BODY    = 2'd2
  } crc_step_e;

  phase_e                              phase;
  logic                                started;
  logic                                scrubbing;
  logic                                read_start;
  logic                                image_valid;
  logic                                image_clean;

  // OTP requests
  logic             [  OTP_ADDR_W-1:0] request_addr;
  logic             [ RSP_COUNT_W-1:0] outstanding;
  logic             [ RSP_COUNT_W-1:0] rsp_count;
  logic                                request_taken;
  logic             [             1:0] header_left;

  // Response buffer in front of the decoder
  logic                                rsp_push;
  logic                                rsp_in_ready;
  logic                                rsp_out_valid;
  logic                                rsp_out_ready;
  logic             [      WORD_W-1:0] rsp_out_data;

  // Codeword framing
  logic             [      BODY_W-1:0] body_left;
  logic             [   CW_LEFT_W-1:0] cw_left;
  logic             [  RS_WORDS_W-1:0] cw_data;
  logic                                cw_first;
  logic                                cw_last;
  logic                                decoder_taken;

  // Decoder output
  logic                                decoder_valid;
  logic             [      WORD_W-1:0] decoder_data;
  logic                                decoder_last;
  logic                                decoder_uncorrectable;
  logic                                decoder_first;
  logic                                decoder_tag;
  logic             [      RS_T_W-1:0] decoder_corrected;
  logic                                decoder_busy;
  logic                                decoded_valid;
  logic             [      WORD_W-1:0] decoded_data;
  logic                                decoded_uncorrectable;
  logic             [      BODY_W-1:0] decoded_index;
  logic                                decoded_payload;
  logic                                decoded_crc;
  logic             [      WORD_W-1:0] low_word;
  logic                                uncorrectable_seen;

  // CRC-32 over the constant header and the payload
  crc_step_e                           crc_step;
  logic                                crc_init;
  logic                                crc_valid;
  logic             [      WORD_W-1:0] crc_data;
  logic                                crc_feed_init;
  logic                                crc_feed_valid;
  logic             [      WORD_W-1:0] crc_feed_data;
  logic             [      WORD_W-1:0] crc_value;
  logic                                verdict;
  logic             [      WORD_W-1:0] crc_word;
  logic                                image_bad;

  // Image RAM
  logic                                ram_en;
  logic                                ram_write_en;
  logic             [IMAGE_ADDR_W-1:0] ram_addr;
  logic             [            63:0] ram_write_data;
  logic             [            63:0] ram_read_data;
  logic                                scrub_ram_en;
  logic             [IMAGE_ADDR_W-1:0] scrub_ram_addr;

  // LOAD stream
  logic             [LOAD_INDEX_W-1:0] read_index;
  logic                                read_issue;
  logic                                read_inflight;
  logic             [LOAD_COUNT_W-1:0] load_count;
  logic                                load_in_ready;
  cpn_repair_word_t                    load_word;
  logic             [     MACRO_W-1:0] load_macro;
  logic                                load_taken;
  logic                                loads_granted;
  logic                                last_response;
  logic                                load_valid;
  cpn_rb_req_t                         load_req;
  logic                                scrub_rb_valid;
  cpn_rb_req_t                         scrub_rb_req;

  // Start one cycle after the release
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) started <= 1'b0;
    else started <= 1'b1;
  end

  // Issue OTP reads while the buffer has room for every answer
  assign otp_req_valid = started && request_addr != OTP_ADDR_W'(IMAGE_WORDS) &&
      (32'(outstanding) + 32'(rsp_count)) < RSP_DEPTH;
  assign otp_req_addr = request_addr;
  assign request_taken = otp_req_valid && otp_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_addr <= '0;
      outstanding  <= '0;
      header_left  <= 2'(HEADER_WORDS);
    end else begin
      if (request_taken) request_addr <= request_addr + 1'b1;
      outstanding <= outstanding + RSP_COUNT_W'(request_taken) - RSP_COUNT_W'(otp_rsp_valid);
      if (otp_rsp_valid && header_left != '0) header_left <= header_left - 1'b1;
      if (read_start) begin
        request_addr <= '0;
        header_left  <= 2'(HEADER_WORDS);
      end
    end
  end

  // Drop the stored header words
  assign rsp_push = otp_rsp_valid && header_left == '0;

  // At most one answer waits here, because the decoder takes a word in every
  // cycle of an image, whose codewords are full but the last. The credit still
  // counts eight entries, so that eight reads cover the OTP's latency and
  // every answer has a place whatever the decoder does.

  cpn_fifo #(
      .T(logic [WORD_W-1:0]),
      .DEPTH(RSP_DEPTH)
  ) u_rsp_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(rsp_push),
      .in_ready(rsp_in_ready),
      .in_data(otp_rsp_data),
      .out_valid(rsp_out_valid),
      .out_ready(rsp_out_ready),
      .out_data(rsp_out_data),
      .count(rsp_count)
  );

  // Cut the body into codewords
  assign cw_first = cw_left == '0;
  assign cw_last = cw_left == CW_LEFT_W'(1);
  assign cw_data = (body_left >= BODY_W'(CW_DATA)) ? RS_WORDS_W'(CW_DATA) : RS_WORDS_W'(body_left);
  assign decoder_taken = rsp_out_valid && rsp_out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      body_left <= BODY_W'(BODY_WORDS);
      cw_left   <= '0;
    end else if (read_start) begin
      body_left <= BODY_W'(BODY_WORDS);
      cw_left   <= '0;
    end else if (decoder_taken) begin
      if (cw_first) begin
        body_left <= body_left - BODY_W'(cw_data);
        cw_left   <= CW_LEFT_W'(cw_data) + CW_LEFT_W'(CW_PARITY - 1);
      end else begin
        cw_left <= cw_left - 1'b1;
      end
    end
  end

  // Decoder at t = 16; its output cannot stall
  cpn_rs_dec #(
      .CFG  (CFG),
      .TAG_W(1)
  ) u_decoder (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_valid         (rsp_out_valid),
      .in_ready         (rsp_out_ready),
      .in_data          (rsp_out_data),
      .in_first         (cw_first),
      .in_last          (cw_last),
      .in_t             (RS_T_W'(RS_T)),
      .in_data_words    (cw_data),
      .in_tag           (1'b0),
      .out_valid        (decoder_valid),
      .out_data         (decoder_data),
      .out_first        (decoder_first),
      .out_last         (decoder_last),
      .out_tag          (decoder_tag),
      .out_uncorrectable(decoder_uncorrectable),
      .out_corrected    (decoder_corrected),
      .busy             (decoder_busy)
  );

  // Register the decoded words
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decoded_valid         <= 1'b0;
      decoded_uncorrectable <= 1'b0;
    end else begin
      decoded_valid         <= decoder_valid;
      decoded_uncorrectable <= decoder_valid && decoder_last && decoder_uncorrectable;
    end
  end

  always_ff @(posedge clk) begin
    if (decoder_valid) decoded_data <= decoder_data;
  end

  // Count decoded words and keep the low half of each repair word
  assign decoded_payload = decoded_valid && decoded_index != BODY_W'(PAYLOAD_WORDS);
  assign decoded_crc = decoded_valid && decoded_index == BODY_W'(PAYLOAD_WORDS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decoded_index      <= '0;
      uncorrectable_seen <= 1'b0;
    end else if (read_start) begin
      decoded_index      <= '0;
      uncorrectable_seen <= 1'b0;
    end else begin
      if (decoded_valid) decoded_index <= decoded_index + 1'b1;
      if (decoded_uncorrectable) uncorrectable_seen <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (decoded_payload && !decoded_index[0]) low_word <= decoded_data;
  end

  // Feed the constant header, then every payload word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) crc_step <= CRC_HEADER0;
    else if (read_start) crc_step <= CRC_HEADER0;
    else if (crc_step == CRC_HEADER0) crc_step <= CRC_HEADER1;
    else if (crc_step == CRC_HEADER1) crc_step <= CRC_BODY;
  end

  always_comb begin
    crc_feed_init  = 1'b0;
    crc_feed_valid = decoded_payload;
    crc_feed_data  = decoded_data;
    if (crc_step == CRC_HEADER0) begin
      crc_feed_init  = 1'b1;
      crc_feed_valid = 1'b1;
      crc_feed_data  = IMAGE_HEADER[63:32];
    end else if (crc_step == CRC_HEADER1) begin
      crc_feed_valid = 1'b1;
      crc_feed_data  = IMAGE_HEADER[31:0];
    end
  end

  // Register the CRC input, so the select of the header words stays out of
  // the CRC update; the check of the CRC word follows one cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_init  <= 1'b0;
      crc_valid <= 1'b0;
      crc_data  <= '0;
      verdict   <= 1'b0;
      crc_word  <= '0;
    end else begin
      crc_init  <= crc_feed_init;
      crc_valid <= crc_feed_valid;
      crc_data  <= crc_feed_data;
      verdict   <= decoded_crc;
      if (decoded_crc) crc_word <= decoded_data;
    end
  end

  cpn_crc32 u_crc (
      .clk  (clk),
      .rst_n(rst_n),
      .init (crc_init),
      .valid(crc_valid),
      .data (crc_data),
      .crc  (crc_value)
  );

  // The CRC word is the last word of the last codeword, so it carries the last verdict
  assign image_bad = uncorrectable_seen || crc_value != crc_word;

  // Image RAM: payload writes while reading, then LOAD reads
  assign ram_write_en = decoded_payload && decoded_index[0];
  assign ram_en = ram_write_en || read_issue || scrub_ram_en;
  always_comb begin
    ram_addr = decoded_index[IMAGE_ADDR_W:1];
    if (read_issue) ram_addr = read_index[IMAGE_ADDR_W-1:0];
    else if (scrub_ram_en) ram_addr = scrub_ram_addr;
  end
  assign ram_write_data = {decoded_data, low_word};

  cpn_ram_1p #(
      .WIDTH(64),
      .DEPTH(IMAGE_DEPTH)
  ) u_image_ram (
      .clk(clk),
      .en(ram_en),
      .write_en(ram_write_en),
      .addr(ram_addr),
      .write_data(ram_write_data),
      .read_data(ram_read_data)
  );

  // Read ahead while the LOAD buffer has room for every read in flight. At
  // most one LOAD waits, because only the loader is granted before
  // repair_ready, but the count includes the RAM read in flight and the LOAD
  // leaving in this cycle, so a LOAD in every cycle needs three entries. The
  // fourth stays because the FIFO's own count check is constant at three,
  // which lint refuses.
  assign read_issue = phase == PHASE_APPLY && read_index != LOAD_INDEX_W'(M) &&
      (32'(load_count) + 32'(read_inflight)) < LOAD_DEPTH;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_index    <= '0;
      read_inflight <= 1'b0;
    end else begin
      if (read_issue) read_index <= read_index + 1'b1;
      read_inflight <= read_issue;
    end
  end

  cpn_fifo #(
      .T(cpn_repair_word_t),
      .DEPTH(LOAD_DEPTH)
  ) u_load_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(read_inflight),
      .in_ready(load_in_ready),
      .in_data(ram_read_data),
      .out_valid(load_valid),
      .out_ready(rb_ready),
      .out_data(load_word),
      .count(load_count)
  );

  // Send the LOADs in macro order
  always_comb begin
    load_req       = '0;
    load_req.op    = RB_LOAD;
    load_req.src   = RB_SRC_LOADER;
    load_req.macro = load_macro;
    load_req.word  = load_word;
  end

  assign load_taken = load_valid && rb_ready;

  // The boot LOADs and the scrub's requests never overlap
  assign rb_valid = load_valid || scrub_rb_valid;
  assign rb_req = load_valid ? load_req : scrub_rb_req;
  assign last_response = rb_rsp_valid && rb_rsp.src == RB_SRC_LOADER && rb_rsp.op == RB_LOAD &&
      rb_rsp.macro == MACRO_W'(M - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_macro    <= '0;
      loads_granted <= 1'b0;
    end else if (load_taken) begin
      load_macro <= load_macro + 1'b1;
      if (load_macro == MACRO_W'(M - 1)) loads_granted <= 1'b1;
    end
  end

  // Verdict, LOADs and the end of the boot load
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase         <= PHASE_READ;
      scrubbing     <= 1'b0;
      repair_ready  <= 1'b0;
      boot_status   <= BOOT_RUNNING;
      uncorrectable <= 1'b0;
      image_valid   <= 1'b0;
      image_clean   <= 1'b0;
    end else begin
      uncorrectable <= 1'b0;
      image_valid   <= 1'b0;
      case (phase)
        PHASE_READ: begin
          if (verdict && scrubbing) begin
            phase         <= PHASE_DONE;
            scrubbing     <= 1'b0;
            image_valid   <= 1'b1;
            image_clean   <= !image_bad;
            uncorrectable <= image_bad;
          end else if (verdict) begin
            if (image_bad) begin
              phase         <= PHASE_DONE;
              repair_ready  <= 1'b1;
              boot_status   <= BOOT_BAD;
              uncorrectable <= 1'b1;
            end else begin
              phase <= PHASE_APPLY;
            end
          end
        end
        PHASE_APPLY: begin
          if (read_index == LOAD_INDEX_W'(M)) phase <= PHASE_WAIT;
        end
        PHASE_WAIT: begin
          if (loads_granted && last_response) begin
            phase        <= PHASE_DONE;
            repair_ready <= 1'b1;
            boot_status  <= BOOT_CLEAN;
          end
        end
        default: begin
          if (read_start) begin
            phase     <= PHASE_READ;
            scrubbing <= 1'b1;
          end
        end
      endcase
    end
  end

  // Note the first clean image applied, at boot or by a scrub pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      image_applied <= 1'b0;
    end else if (phase == PHASE_WAIT && loads_granted && last_response) begin
      image_applied <= 1'b1;
    end else if (scrub_pass_end && !scrub_pass_bad) begin
      image_applied <= 1'b1;
    end
  end

  // Periodic scrub, flight build only
  if (IS_FLIGHT) begin : g_scrub
    cpn_repair_scrub #(
        .CFG(CFG)
    ) u_scrub (
        .clk(clk),
        .rst_n(rst_n),
        .repair_ready(repair_ready),
        .interval(scrub_interval),
        .interval_lowered(scrub_interval_lowered),
        .read_start(read_start),
        .image_valid(image_valid),
        .image_clean(image_clean),
        .ram_en(scrub_ram_en),
        .ram_addr(scrub_ram_addr),
        .ram_data(ram_read_data),
        .rb_valid(scrub_rb_valid),
        .rb_ready(rb_ready),
        .rb_req(scrub_rb_req),
        .rb_rsp_valid(rb_rsp_valid),
        .rb_rsp(rb_rsp),
        .busy(scrub_busy),
        .pass_end(scrub_pass_end),
        .pass_bad(scrub_pass_bad),
        .restored(scrub_restored),
        .restored_macro(scrub_restored_macro)
    );
  end else begin : g_no_scrub
    assign read_start = 1'b0;
    assign scrub_ram_en = 1'b0;
    assign scrub_ram_addr = '0;
    assign scrub_rb_valid = 1'b0;
    assign scrub_rb_req = '0;
    assign scrub_busy = 1'b0;
    assign scrub_pass_end = 1'b0;
    assign scrub_pass_bad = 1'b0;
    assign scrub_restored = 1'b0;
    assign scrub_restored_macro = '0;

    // The interval, the image verdict and the READ answers are read only by the scrub
    logic unused_scrub;
    assign unused_scrub = ^{scrub_interval, scrub_interval_lowered, image_valid, image_clean,
                           rb_rsp.modified, rb_rsp.pending, rb_rsp.aged, rb_rsp.word};
  end

  // Outputs and response fields the loader has no use for
  logic unused;
  assign unused = ^{decoder_tag, decoder_first, decoder_corrected, decoder_busy, rb_rsp.status,
                    rb_rsp.disagree};

  // Handshakes
  // Checked one edge late, because the first edge in reset is what clears the
  // outputs when the reset net starts out low in simulation
  assert property (@(posedge clk) !rst_n |=> !otp_req_valid && !rb_valid)
  else $error("cpn_repair_loader: request offered in reset");
  assert property (@(posedge clk) disable iff (!rst_n) otp_req_valid && !otp_req_ready |=>
      otp_req_valid && $stable(
      otp_req_addr
  ))
  else $error("cpn_repair_loader: OTP request withdrawn or changed");
  assert property (@(posedge clk) disable iff (!rst_n) request_taken |=> request_addr == $past(
      request_addr
  ) + 1'b1)
  else $error("cpn_repair_loader: OTP address not advanced by its grant");
  assert property (@(posedge clk) disable iff (!rst_n) !request_taken && !read_start |=> $stable(
      request_addr
  ))
  else $error("cpn_repair_loader: OTP address moved without a grant");
  assert property (@(posedge clk) disable iff (!rst_n) otp_rsp_valid |-> outstanding != '0)
  else $error("cpn_repair_loader: OTP response without a request");
  assert property (@(posedge clk) disable iff (!rst_n) rsp_push |-> rsp_in_ready)
  else $error("cpn_repair_loader: OTP response buffer overflow");
  assert property (@(posedge clk) disable iff (!rst_n) 32'(rsp_count) <= RSP_BOUND)
  else $error("cpn_repair_loader: OTP answers wait, the decoder stalled inside an image");
  assert property (@(posedge clk) disable iff (!rst_n) rb_valid && !rb_ready |=>
      rb_valid && $stable(
      rb_req
  ))
  else $error("cpn_repair_loader: request withdrawn or changed");
  assert property (@(posedge clk) disable iff (!rst_n) !(load_valid && scrub_rb_valid))
  else $error("cpn_repair_loader: LOAD met a scrub request");

  // Framing and buffers
  assert property (@(posedge clk) disable iff (!rst_n) rsp_out_valid |->
      body_left != '0 || cw_left != '0)
  else $error("cpn_repair_loader: OTP word past the end of the body");
  assert property (@(posedge clk) disable iff (!rst_n) decoded_valid |->
      decoded_index <= BODY_W'(PAYLOAD_WORDS) && phase == PHASE_READ)
  else $error("cpn_repair_loader: decoded word past the CRC word");
  assert property (@(posedge clk) disable iff (!rst_n) decoded_valid |-> crc_step == CRC_BODY)
  else $error("cpn_repair_loader: decoded word met the header feed");
  assert property (@(posedge clk) disable iff (!rst_n) read_start |->
      phase == PHASE_DONE && outstanding == '0 && rsp_count == '0 && !decoder_busy)
  else $error("cpn_repair_loader: scrub read started before the last one ended");
  assert property (@(posedge clk) disable iff (!rst_n) scrub_ram_en |->
      phase == PHASE_DONE && !ram_write_en && !read_issue)
  else $error("cpn_repair_loader: scrub read of the image RAM met a load");
  assert property (@(posedge clk) disable iff (!rst_n) read_inflight |-> load_in_ready)
  else $error("cpn_repair_loader: LOAD buffer overflow");
  assert property (@(posedge clk) disable iff (!rst_n) 32'(load_count) <= LOAD_BOUND)
  else $error("cpn_repair_loader: LOADs wait, the bus missed a grant to the loader");
  assert property (@(posedge clk) disable iff (!rst_n) read_issue |-> !ram_write_en)
  else $error("cpn_repair_loader: image RAM read met a write");

  // Invariants
  assert property (@(posedge clk) disable iff (!rst_n) load_valid |->
      phase inside {PHASE_APPLY, PHASE_WAIT} && !uncorrectable_seen)
  else $error("cpn_repair_loader: LOAD without a clean image");
  assert property (@(posedge clk) disable iff (!rst_n) repair_ready |=> repair_ready)
  else $error("cpn_repair_loader: repair_ready fell");
  assert property (@(posedge clk) disable iff (!rst_n) repair_ready == (boot_status != BOOT_RUNNING))
  else $error("cpn_repair_loader: boot status out of step with repair_ready");
  assert property (@(posedge clk) disable iff (!rst_n) uncorrectable |->
      (boot_status == BOOT_BAD && $rose(
      repair_ready
  )) || (image_valid && !image_clean))
  else $error("cpn_repair_loader: uncorrectable event without a bad image");
  assert property (@(posedge clk) disable iff (!rst_n) boot_status != 2'd3)
  else $error("cpn_repair_loader: undefined boot status");

endmodule
