// Packet-path testbench helpers: zlib CRC-32 and Reed-Solomon encoding

#include <cstdint>
#include <vector>
#include <zlib.h>

#include "cpn_rs.h"

extern "C" {

// Continue a zlib CRC-32 over one word, lowest byte first
unsigned int tb_crc32_word(unsigned int crc, unsigned int word) {
    unsigned char bytes[4];
    for (int i = 0; i < 4; i++) bytes[i] = (word >> (8 * i)) & 0xff;
    return static_cast<unsigned int>(crc32(crc, bytes, 4));
}

}

namespace {

std::vector<uint8_t> message;
std::vector<uint8_t> parity;

}  // namespace

extern "C" {

void tb_rs_clear() { message.clear(); }

void tb_rs_push(int symbol) { message.push_back(static_cast<uint8_t>(symbol)); }

// Encode the pushed symbols with the reference model's codec, which the
// top-level tests check against reedsolo; returns the parity count
int tb_rs_encode(int t) {
    int nsym = 2 * t;
    parity = cpn::rs_parity(message, nsym);
    return nsym;
}

int tb_rs_parity(int index) { return parity.at(index); }

}
