// Test compression reference model

#ifndef CPN_COMPRESS_H
#define CPN_COMPRESS_H

#include <cstdint>
#include <optional>
#include <random>
#include <vector>

namespace cpn {

constexpr int COMPACT_OUTPUTS = 8;
constexpr int MAX_COMPRESS_INPUTS = 8;

// Compactor outputs fed by each scan-out channel
constexpr uint8_t COMPACTOR_ROWS[32] = {
    0x0B, 0x16, 0x2C, 0x58, 0xB0, 0x61, 0xC2, 0x85,  //
    0x23, 0x46, 0x8C, 0x19, 0x32, 0x64, 0xC8, 0x91,  //
    0x15, 0x2A, 0x54, 0xA8, 0x51, 0xA2, 0x45, 0x8A,  //
    0x49, 0x92, 0x25, 0x4A, 0x94, 0x29, 0x52, 0xA4,
};

// log2 of d = 1, 2, 4 or 8; -1 for any other value
int compress_inputs_log2(int inputs);
// Warm-up frames I = 32 / d
inline int compress_warmup(int inputs) { return inputs > 0 ? 32 / inputs : 0; }
// V_u of one used frame: input i (bit i) at stage i x 32 / d
uint32_t inject_vector(uint32_t inputs, int inputs_log2);
// R_u = step(R_(u-1)) XOR V_u
uint32_t decompress_step(uint32_t state, uint32_t inputs, int inputs_log2);
// scan_in channel c of a shift: parity(R_u & TAPS[c])
int phase_bit(uint32_t state, int channel);
// scan_in bits 0 to channels - 1 of a shift
uint32_t decompress_channels(uint32_t state, int channels);
// Compactor outputs of a scan-out sample whose channels at and above w are already cleared
uint8_t compact(uint32_t sample);

// scan_in of every shift of a compressed host whose pattern uses all I + L frames,
// from its inputs per used frame (bit i = input i)
std::vector<uint32_t> expand_inputs(int inputs, int length, int channels,
                                    const std::vector<uint32_t>& inputs_per_used_frame);

// One care bit of a test cube: scan_in channel of shift j must be value
struct CareBit {
  int shift;
  int channel;
  int value;
};

// Inputs of the I + L used frames that place every care bit, solved over GF(2) with the
// free variables drawn from rng; nullopt when the cube is inconsistent
std::optional<std::vector<uint32_t>> encode_cube(int inputs, int length, const std::vector<CareBit>& cares,
                                                 std::mt19937_64& rng);

// Rank of the map from the warm-up inputs to the register after the warm-up
int warmup_rank(int inputs);
// Rank of the 32 by 32 phase shifter matrix
int phase_shifter_rank();
// Every row has three ones and the 32 rows are distinct
bool compactor_rows_ok();

}  // namespace cpn

#endif
