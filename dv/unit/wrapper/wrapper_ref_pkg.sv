// Reference model of the core wrapper

// Only rtl/ is counted, so the testbench carries no coverage points
/* verilator coverage_off */

package wrapper_ref_pkg;

  localparam int MAX_CHANNELS = 32;
  localparam int MAX_FUNCTIONAL = 128;

  localparam int OPCODE_W = 4;
  localparam int OPCODES = 16;

  // Opcodes as the specification lists them
  localparam bit [OPCODE_W-1:0] OP_WS_BYPASS = 4'h0;
  localparam bit [OPCODE_W-1:0] OP_WS_PRELOAD = 4'h1;
  localparam bit [OPCODE_W-1:0] OP_WS_EXTEST = 4'h2;
  localparam bit [OPCODE_W-1:0] OP_WS_INTEST = 4'h3;
  localparam bit [OPCODE_W-1:0] OP_WS_CLAMP = 4'h4;
  localparam bit [OPCODE_W-1:0] OP_WS_SAFE = 4'h5;
  localparam bit [OPCODE_W-1:0] OP_WP_EXTEST = 4'h6;
  localparam bit [OPCODE_W-1:0] OP_WP_INTEST = 4'h7;

  typedef bit bit_array_t[];
  typedef bit [MAX_CHANNELS-1:0] channel_bits_t;
  typedef bit [MAX_FUNCTIONAL-1:0] functional_bits_t;

  // Wrapper inputs of one cycle
  typedef struct {
    bit               wrstn;
    bit               wsi;
    bit               select_wir;
    bit               shift_wr;
    bit               capture_wr;
    bit               update_wr;
    channel_bits_t    wp_si;
    bit               wp_shift;
    bit               wp_capture;
    channel_bits_t    wp_ce;
    channel_bits_t    core_so;
    functional_bits_t func_in;
    functional_bits_t core_out;
  } wrapper_inputs_t;

  // Expected wrapper outputs, with the bits the model knows
  typedef struct {
    bit               wso;
    bit               wso_known;
    channel_bits_t    wp_so;
    channel_bits_t    wp_so_known;
    channel_bits_t    core_si;
    bit               core_shift;
    bit               core_capture;
    channel_bits_t    core_ce;
    functional_bits_t core_in;
    functional_bits_t core_in_known;
    functional_bits_t func_out;
    functional_bits_t func_out_known;
  } wrapper_outputs_t;

  function automatic string opcode_name(bit [OPCODE_W-1:0] opcode);
    case (opcode)
      OP_WS_BYPASS:  return "WS_BYPASS";
      OP_WS_PRELOAD: return "WS_PRELOAD";
      OP_WS_EXTEST:  return "WS_EXTEST";
      OP_WS_INTEST:  return "WS_INTEST";
      OP_WS_CLAMP:   return "WS_CLAMP";
      OP_WS_SAFE:    return "WS_SAFE";
      OP_WP_EXTEST:  return "WP_EXTEST";
      OP_WP_INTEST:  return "WP_INTEST";
      default:       return $sformatf("unlisted 0x%0h", opcode);
    endcase
  endfunction

  function automatic bit is_serial(bit [OPCODE_W-1:0] instruction);
    return instruction inside {OP_WS_PRELOAD, OP_WS_EXTEST, OP_WS_INTEST};
  endfunction

  function automatic bit is_parallel(bit [OPCODE_W-1:0] instruction);
    return instruction inside {OP_WP_EXTEST, OP_WP_INTEST};
  endfunction

  function automatic bit is_test(bit [OPCODE_W-1:0] instruction);
    return is_serial(instruction) || is_parallel(instruction);
  endfunction

  function automatic bit is_intest(bit [OPCODE_W-1:0] instruction);
    return instruction inside {OP_WS_INTEST, OP_WP_INTEST};
  endfunction

  function automatic bit is_extest(bit [OPCODE_W-1:0] instruction);
    return instruction inside {OP_WS_EXTEST, OP_WP_EXTEST};
  endfunction

  // Stimulus source of one parameter set, xorshift64*, so that a seed gives the
  // same sequence in every simulator
  class stimulus_random;
    bit [63:0] state;

    function new(bit [63:0] seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == '0) state = 64'h1;
      void'(next());
    endfunction

    function bit [31:0] next();
      bit [63:0] product;
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      product = state * 64'h2545_F491_4F6C_DD1D;
      return product[63:32];
    endfunction

    // Uniform in 0 .. limit - 1
    function int below(int limit);
      return int'(next() % limit);
    endfunction

    function bit chance(int percent);
      return below(100) < percent;
    endfunction

    function channel_bits_t channel_bits();
      return next();
    endfunction

    function functional_bits_t functional_bits();
      functional_bits_t value;
      for (int word = 0; word < MAX_FUNCTIONAL / 32; word++) value[word*32+:32] = next();
      return value;
    endfunction
  endclass

  class wrapper_ref;
    // Sizes
    int                              inputs;
    int                              outputs;
    int                              chains;
    int                              wbr_chains;
    int                              length;
    int                              channels;
    functional_bits_t                safe_inputs;
    functional_bits_t                safe_outputs;

    // First cell and length of every WBR chain
    int                              chain_first  [];
    int                              chain_length [];

    // WIR and WBY
    bit               [OPCODE_W-1:0] wir_shift;
    bit               [OPCODE_W-1:0] wir_update;
    bit                              bypass_bit;
    bit                              bypass_known;

    // WBR stages; a shift stage is not reset, so its bits start unknown
    bit                              shift_stage  [];
    bit                              shift_known  [];
    bit                              update_stage [];
    bit                              update_known [];

    // Events of the last edge, for the testbench's tallies
    bit                              wbr_shifted;
    bit                              wbr_captured;
    bit                              wbr_updated;

    function new(int inputs, int outputs, int chains, int wbr_chains, functional_bits_t safe_inputs,
                 functional_bits_t safe_outputs);
      int quotient;
      int remainder;
      int first;
      this.inputs = inputs;
      this.outputs = outputs;
      this.chains = chains;
      this.wbr_chains = wbr_chains;
      this.length = inputs + outputs;
      this.channels = chains + wbr_chains;
      this.safe_inputs = safe_inputs;
      this.safe_outputs = safe_outputs;

      // Split the WBR into chains of consecutive cells, longer chains first
      quotient = length / wbr_chains;
      remainder = length % wbr_chains;
      chain_first = new[wbr_chains];
      chain_length = new[wbr_chains];
      first = 0;
      for (int c = 0; c < wbr_chains; c++) begin
        chain_first[c]  = first;
        chain_length[c] = quotient + (c < remainder ? 1 : 0);
        first += chain_length[c];
      end

      shift_stage  = new[length];
      shift_known  = new[length];
      update_stage = new[length];
      update_known = new[length];
      foreach (shift_known[i]) shift_known[i] = 1'b0;
      bypass_known = 1'b0;
      reset();
    endfunction

    // Asynchronous effect of wrstn low. The specification gives WBY no reset, so
    // its bit is unknown until a shift or capture with wrstn high.
    function void reset();
      wir_update = OP_WS_BYPASS;
      wir_shift = '0;
      bypass_known = 1'b0;
      for (int i = 0; i < length; i++) begin
        update_stage[i] = safe_value(i);
        update_known[i] = 1'b1;
      end
    endfunction

    function bit safe_value(int position);
      if (position < inputs) return safe_inputs[position];
      return safe_outputs[position-inputs];
    endfunction

    // Instruction that the update stage decodes to
    function bit [OPCODE_W-1:0] instruction();
      return (wir_update <= OP_WP_INTEST) ? wir_update : OP_WS_BYPASS;
    endfunction

    function int longest_chain();
      return chain_length[0];
    endfunction

    // Outputs for the given inputs and the present state
    function wrapper_outputs_t evaluate(wrapper_inputs_t pins);
      wrapper_outputs_t out;
      bit [OPCODE_W-1:0] op;
      op  = instruction();
      out = '{default: '0};

      // WSO
      if (pins.select_wir) begin
        out.wso = wir_shift[0];
        out.wso_known = 1'b1;
      end else if (is_serial(op)) begin
        out.wso = shift_stage[0];
        out.wso_known = shift_known[0];
      end else begin
        out.wso = bypass_bit;
        out.wso_known = bypass_known;
      end

      // Internal chains pass through
      for (int c = 0; c < chains; c++) begin
        out.core_si[c] = pins.wp_si[c];
        out.wp_so[c] = pins.core_so[c];
        out.wp_so_known[c] = 1'b1;
      end

      // WBR chains on the WPP
      for (int c = 0; c < wbr_chains; c++) begin
        if (is_parallel(op)) begin
          out.wp_so[chains+c] = shift_stage[chain_first[c]];
          out.wp_so_known[chains+c] = shift_known[chain_first[c]];
        end else begin
          out.wp_so[chains+c] = 1'b0;
          out.wp_so_known[chains+c] = 1'b1;
        end
      end

      // Core strobes
      if (chains > 0) begin
        out.core_shift = (op inside {OP_WS_BYPASS, OP_WS_CLAMP, OP_WS_SAFE, OP_WP_INTEST}) &&
            pins.wp_shift;
        if (op inside {OP_WS_BYPASS, OP_WS_INTEST, OP_WS_CLAMP, OP_WS_SAFE, OP_WP_INTEST}) begin
          out.core_capture = pins.wp_capture;
          for (int c = 0; c < chains; c++) out.core_ce[c] = pins.wp_ce[c];
        end
      end

      // Core inputs
      for (int i = 0; i < inputs; i++) begin
        out.core_in_known[i] = 1'b1;
        case (op)
          OP_WS_BYPASS, OP_WS_PRELOAD: out.core_in[i] = pins.func_in[i];
          OP_WS_EXTEST, OP_WP_EXTEST, OP_WS_SAFE: out.core_in[i] = safe_inputs[i];
          default: begin
            out.core_in[i] = update_stage[i];
            out.core_in_known[i] = update_known[i];
          end
        endcase
      end

      // Functional outputs; a wrapper without outputs drives one low bit
      if (outputs == 0) out.func_out_known[0] = 1'b1;
      for (int o = 0; o < outputs; o++) begin
        out.func_out_known[o] = 1'b1;
        case (op)
          OP_WS_BYPASS, OP_WS_PRELOAD: out.func_out[o] = pins.core_out[o];
          OP_WS_INTEST, OP_WP_INTEST, OP_WS_SAFE: out.func_out[o] = safe_outputs[o];
          default: begin
            out.func_out[o] = update_stage[inputs+o];
            out.func_out_known[o] = update_known[inputs+o];
          end
        endcase
      end
      return out;
    endfunction

    // Capture source of one cell under a test instruction
    function bit capture_source(int position, bit [OPCODE_W-1:0] op, wrapper_inputs_t pins);
      if (position >= inputs) return pins.core_out[position-inputs];
      if (is_intest(op)) return update_stage[position];
      return pins.func_in[position];
    endfunction

    // State after a rising edge of clk with wrstn high
    function void clock(wrapper_inputs_t pins);
      bit [OPCODE_W-1:0] op;
      bit [OPCODE_W-1:0] next_wir_shift;
      bit [OPCODE_W-1:0] next_wir_update;
      bit next_shift[];
      bit next_known[];
      bit next_update[];
      bit next_update_known[];

      wbr_shifted  = 1'b0;
      wbr_captured = 1'b0;
      wbr_updated  = 1'b0;
      if (!pins.wrstn) begin
        reset();
        return;
      end

      op = instruction();
      next_wir_shift = wir_shift;
      next_wir_update = wir_update;
      next_shift = shift_stage;
      next_known = shift_known;
      next_update = update_stage;
      next_update_known = update_known;

      if (pins.select_wir) begin
        // WIR between WSI and WSO
        if (pins.capture_wr) next_wir_shift = wir_update;
        if (pins.shift_wr) next_wir_shift = {pins.wsi, wir_shift[OPCODE_W-1:1]};
        if (pins.update_wr) next_wir_update = wir_shift;
      end else if (is_serial(op)) begin
        // WBR as one serial register
        if (pins.shift_wr) begin
          for (int i = 0; i < length - 1; i++) begin
            next_shift[i] = shift_stage[i+1];
            next_known[i] = shift_known[i+1];
          end
          next_shift[length-1] = pins.wsi;
          next_known[length-1] = 1'b1;
          wbr_shifted = 1'b1;
        end
      end else begin
        // WBY
        if (pins.shift_wr) begin
          bypass_bit   = pins.wsi;
          bypass_known = 1'b1;
        end
        if (pins.capture_wr) begin
          bypass_bit   = 1'b0;
          bypass_known = 1'b1;
        end
      end

      // WBR chains on the WPP
      if (is_parallel(op) && pins.wp_shift) begin
        for (int c = 0; c < wbr_chains; c++) begin
          if (pins.wp_ce[chains+c]) begin
            int first = chain_first[c];
            int last = chain_first[c] + chain_length[c] - 1;
            for (int i = first; i < last; i++) begin
              next_shift[i] = shift_stage[i+1];
              next_known[i] = shift_known[i+1];
            end
            next_shift[last] = pins.wp_si[chains+c];
            next_known[last] = 1'b1;
            wbr_shifted = 1'b1;
          end
        end
      end

      // Capture and update of the WBR under a test instruction
      if (is_test(op) && !pins.select_wir) begin
        if (pins.capture_wr) begin
          for (int i = 0; i < length; i++) begin
            next_shift[i] = capture_source(i, op, pins);
            next_known[i] = (i < inputs && is_intest(op)) ? update_known[i] : 1'b1;
          end
          wbr_captured = 1'b1;
        end
        if (pins.update_wr) begin
          next_update = shift_stage;
          next_update_known = shift_known;
          wbr_updated = 1'b1;
        end
      end

      wir_shift = next_wir_shift;
      wir_update = next_wir_update;
      shift_stage = next_shift;
      shift_known = next_known;
      update_stage = next_update;
      update_known = next_update_known;
    endfunction

  endclass

endpackage
