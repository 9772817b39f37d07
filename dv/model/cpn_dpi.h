// Testbench DPI-C functions

#ifndef CPN_DPI_H
#define CPN_DPI_H

#include <svdpi.h>

#ifdef __cplusplus
extern "C" {
#endif

// tb_top calls every function here. Unless noted, a per-cycle call is made once at each
// rising edge of clk: its inputs are the DUT outputs sampled just before the edge, and its
// outputs are driven with nonblocking assignments, so the DUT sees them from this edge on.
// Wide vectors use svBitVecVal words, bit 0 in the low bit of word 0.

// Configuration, called at time zero in this order
void cpn_tb_config(int cfg_sel, int build, int num_nodes, int bus_width, int channels,
                   int log_depth, int num_macros, int idcode);
void cpn_tb_geom(int type, int depth, int width, int col_mux, int spare_cols, int spare_rows,
                 int mirror);
void cpn_tb_macro_type(int macro, int type);

// Tag added to the test name in PASS and FAIL lines (for example a run from random state)
void cpn_tb_tag(const char* tag);

// Start the named test with its seed; returns 0, or non-zero for an unknown test
int cpn_tb_start(const char* test, int seed);

// Packet port, reset and status, once per clk edge. Returns 1 when the run is over.
int cpn_tb_cycle(svBit tp_in_ready, svBit tp_out_valid, int tp_out_data, svBit repair_ready,
                 svBit irq_unrepairable, svBit irq_uncorrectable, svBit irq_scrub_mismatch,
                 svBit* rst_n, svBit* tp_in_valid, int* tp_in_data, svBit* tp_out_ready,
                 svBit* func_traffic);

// Exit code of the finished run, 0 when every check passed
int cpn_tb_finish(void);

// TAP, called every half period of the TCK generator (also while TCK is held).
// tck_now is the level before the call; the outputs are applied at once.
void cpn_tb_tck(svBit tck_now, svBit tdo, svBit tdo_en, svBit* tck, svBit* trst_n, svBit* tms,
                svBit* tdi);

// Scan ports of core node, once per clk edge for node 0 to num_nodes - 1.
// scan_in and scan_ce are 32 bits, channels above CFG.channels are zero.
void cpn_tb_scan(int node, const svBitVecVal* scan_in, svBit shift, svBit capture,
                 const svBitVecVal* scan_ce, svBitVecVal* scan_out);

// Core wrappers. cpn_tb_wants_wrappers says whether the named test runs with the
// configuration's wrapped nodes. cpn_tb_wrapped gives the wrapped-node mask in force at
// time zero (zero for a test that runs every node bare), before cpn_tb_start. At every clk edge, for every node, cpn_tb_wsp comes first with host k's
// wrapper serial port (wso tied low for a bare node), then for a wrapped node cpn_tb_core
// with the wrapper's core side and the functional pins, then cpn_tb_scan with the host's
// scan ports, whose scan_out is ignored for a wrapped node. After cpn_tb_cycle,
// cpn_tb_core_now gives each wrapped core model's scan-out (core_so) and state bits s[0..4]
// for after the edge, and cpn_tb_wrap_poll the interconnect driver and four faults (packed
// tb_fault_pkg::tb_net_fault_t, valid in bit 31). cpn_tb_wir_glitch reports a pin of
// wrapper node that moved while a WIR copy was upset.
int cpn_tb_wants_wrappers(const char* test);
void cpn_tb_wrapped(int mask_low, int mask_high);
void cpn_tb_wsp(int node, svBit wsi, svBit select_wir, svBit shift_wr, svBit capture_wr,
                svBit update_wr, svBit wso);
void cpn_tb_core(int node, const svBitVecVal* core_si, svBit core_shift, svBit core_capture,
                 const svBitVecVal* core_ce, int core_in, int func_in, int func_out);
void cpn_tb_core_now(int node, svBitVecVal* core_so, int* state_bits);
void cpn_tb_wrap_poll(int* driver, int* fault_0, int* fault_1, int* fault_2, int* fault_3);
void cpn_tb_wir_glitch(int node);
// After cpn_tb_cycle: a wrapped node whose three WIR copies the testbench forces to opcode
// from the coming falling edge to the next one, or node -1
void cpn_tb_wir_force_poll(int* node, int* opcode);

// Functional macro port, once per clk edge for each macro while func_traffic is 1.
// req is a packed cpn_mem_req_t (160 bits: en 159, we 158, addr 157:144, wdata 143:0),
// rdata is 144 bits, ecc is a packed cpn_ecc_event_t (23 bits: valid 22, addr 21:8, bit 7:0).
void cpn_tb_func(int macro, const svBitVecVal* rdata, svBit bist_active, svBitVecVal* req,
                 svBitVecVal* ecc);

// Repair word of a macro, called at the clk edge after it changed (and once after time zero)
void cpn_tb_repair_word(int macro, const svBitVecVal* word);

// Voted registers. cpn_tb_voted_copies reports the three copies (128 bits each, zero above
// the register's width) and the disagree output of the watched register before the edge, at
// every edge while one is watched. cpn_tb_voted_poll, called after cpn_tb_cycle, gives the
// register to watch from now on and an upset of it: copy 0 to 2 (-1 for none) whose bit
// (modulo the width) is inverted from the next falling edge of clk for a quarter cycle.
// cpn_tb_voted_glitch reports a change of repair_word[macro] while its register is upset.
void cpn_tb_voted_copies(int target, int index, const svBitVecVal* copy_a,
                         const svBitVecVal* copy_b, const svBitVecVal* copy_c, svBit disagree);
void cpn_tb_voted_poll(int* target, int* index, int* copy, int* bit_index);
void cpn_tb_voted_glitch(int macro);

// Raw macro port (the SRAM model). Called at a clk edge for every macro whose raw_req.en is
// high before the edge. wdata and rdata are 148 bits. rdata is the data the macro shows
// after this edge (for a read, the word read); tb_top drives it on raw_rdata from this edge
// until the next access of the same macro.
void sram_access(int macro, svBit en, svBit we, int addr, const svBitVecVal* wdata,
                 svBitVecVal* rdata);

// OTP model. otp_ready gives otp_req_ready for after this edge, otp_request is called at an
// edge where otp_req_valid and otp_req_ready were both high, and otp_response gives
// otp_rsp_valid and otp_rsp_data for after this edge. Call order at one edge: otp_request,
// otp_response, otp_ready.
int otp_ready(void);
void otp_request(int addr);
void otp_response(svBit* valid, int* data);

#ifdef __cplusplus
}
#endif

#endif
