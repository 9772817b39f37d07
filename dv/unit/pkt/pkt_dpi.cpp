// Packet-path testbench helpers: zlib CRC-32 and a Reed-Solomon encoder

#include <cstdint>
#include <vector>
#include <zlib.h>

extern "C" {

// Continue a zlib CRC-32 over one word, lowest byte first
unsigned int tb_crc32_word(unsigned int crc, unsigned int word) {
    unsigned char bytes[4];
    for (int i = 0; i < 4; i++) bytes[i] = (word >> (8 * i)) & 0xff;
    return static_cast<unsigned int>(crc32(crc, bytes, 4));
}

}

namespace {

// GF(2^8) with primitive polynomial 0x11D and generator 2
struct Field {
    uint8_t exp[512];
    uint8_t log[256];
    Field() {
        int x = 1;
        for (int i = 0; i < 255; i++) {
            exp[i] = static_cast<uint8_t>(x);
            log[x] = static_cast<uint8_t>(i);
            x <<= 1;
            if (x & 0x100) x ^= 0x11d;
        }
        for (int i = 255; i < 512; i++) exp[i] = exp[i - 255];
        log[0] = 0;
    }
    uint8_t mul(uint8_t a, uint8_t b) const {
        if (a == 0 || b == 0) return 0;
        return exp[log[a] + log[b]];
    }
};

const Field field;
std::vector<uint8_t> message;
std::vector<uint8_t> parity;

// Generator with consecutive roots 2^0 .. 2^(nsym-1), highest power first
std::vector<uint8_t> generator(int nsym) {
    std::vector<uint8_t> g{1};
    for (int i = 0; i < nsym; i++) {
        std::vector<uint8_t> next(g.size() + 1, 0);
        uint8_t root = field.exp[i];
        for (size_t j = 0; j < g.size(); j++) {
            next[j] ^= g[j];
            next[j + 1] ^= field.mul(g[j], root);
        }
        g = next;
    }
    return g;
}

}  // namespace

extern "C" {

void tb_rs_clear() { message.clear(); }

void tb_rs_push(int symbol) { message.push_back(static_cast<uint8_t>(symbol)); }

// Encode the pushed symbols the way reedsolo does; returns the parity count
int tb_rs_encode(int t) {
    int nsym = 2 * t;
    std::vector<uint8_t> g = generator(nsym);
    std::vector<uint8_t> work(message);
    work.resize(message.size() + nsym, 0);
    for (size_t i = 0; i < message.size(); i++) {
        uint8_t coef = work[i];
        if (coef == 0) continue;
        for (size_t j = 1; j < g.size(); j++) work[i + j] ^= field.mul(g[j], coef);
    }
    parity.assign(work.begin() + message.size(), work.end());
    return nsym;
}

int tb_rs_parity(int index) { return parity.at(index); }

}
