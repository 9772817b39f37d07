// Reed-Solomon packet tests at the top

#include <fstream>
#include <sstream>

#include "cpn_harness.h"
#include "cpn_rs.h"
#include "top_util.h"

using namespace cpn;

namespace {

std::vector<uint8_t> from_hex(const std::string& text) {
  std::vector<uint8_t> bytes;
  for (size_t i = 0; i + 1 < text.size(); i += 2)
    bytes.push_back(static_cast<uint8_t>(std::stoi(text.substr(i, 2), nullptr, 16)));
  return bytes;
}

void setup_stream(ScanSession& scan, int frames) {
  Harness& h = scan.h;
  for (int k = 0; k < h.cfg().num_nodes; ++k) scan.set_all_chains(k, frames);
  scan.configure_all(frames, frames, true, 32, false);
}

// STREAM packets of the given sizes, all RS-coded at t with errors per codeword
void send_rs_stream(ScanSession& scan, int t, const std::vector<int>& sizes, int errors) {
  TxPacket form;
  form.rs = true;
  form.t = t;
  form.rs_errors_per_codeword = errors;
  size_t position = 0;
  for (int size : sizes) {
    if (position >= scan.stream.size()) break;
    size_t take = std::min<size_t>(size, scan.stream.size() - position);
    TxPacket packet = form;
    packet.type = PKT_STREAM;
    packet.payload.assign(scan.stream.begin() + position, scan.stream.begin() + position + take);
    scan.h.sender().queue(packet);
    position += take;
  }
  scan.stream.erase(scan.stream.begin(), scan.stream.begin() + position);
  scan.send_stream(0, form);
}

}  // namespace

// The harness's codec against reedsolo and galois vectors written at test time
CPN_TEST(rs_model_vectors) {
  std::ifstream file("rs_vectors.txt");
  if (!file) h.abort_test("rs_vectors.txt not found in the run folder (written by gen_rs_vectors.py)");
  std::string line;
  int encodes = 0, decodes = 0;
  while (std::getline(file, line)) {
    std::istringstream fields(line);
    std::string kind, first, second, third;
    int t = 0;
    fields >> kind >> t;
    if (kind == "E") {
      fields >> first >> second;
      std::vector<uint8_t> data = from_hex(first);
      std::vector<uint8_t> codeword = data;
      std::vector<uint8_t> parity = rs_parity(data, 2 * t);
      codeword.insert(codeword.end(), parity.begin(), parity.end());
      h.check(codeword == from_hex(second), "encoding differs from reedsolo at t = %d", t);
      ++encodes;
    } else if (kind == "D") {
      int ok = 0;
      fields >> first >> ok >> third;
      h.check(ok >= 0, "reedsolo and galois disagree on a vector at t = %d", t);
      std::vector<uint8_t> received = from_hex(first);
      RsResult result = rs_decode(received, 2 * t);
      h.check(result.ok == (ok == 1), "decoder says %s at t = %d, reedsolo says %s",
              result.ok ? "correctable" : "uncorrectable", t, ok ? "correctable" : "uncorrectable");
      if (ok == 1) h.check(received == from_hex(third), "corrected word differs at t = %d", t);
      ++decodes;
    }
  }
  h.info("%d encodings and %d decodings compared", encodes, decodes);
  h.check(encodes > 0 && decodes > 0, "no vectors read");
}

// Correctable errors at t = 1 and t = 16 leave every payload bit intact
CPN_TEST(rs_correctable) {
  ScanSession scan(h);
  setup_stream(scan, 20);
  scan.finish(100000);
  for (int t : {1, 16, 7}) {
    h.info("t = %d with up to t errors in every codeword", t);
    scan.add_patterns(30, 0.005, 0.0);
    TxPacket form;
    form.rs = true;
    form.t = t;
    size_t position = 0;
    while (position < scan.stream.size()) {
      size_t size = std::min<size_t>(1 + h.random(400), scan.stream.size() - position);
      TxPacket packet = form;
      packet.type = PKT_STREAM;
      packet.payload.assign(scan.stream.begin() + position, scan.stream.begin() + position + size);
      int codewords = (static_cast<int>(size) + rs_data_words(t)) / rs_data_words(t);
      for (int c = 0; c < codewords; ++c) packet.rs_errors_in_codeword.push_back(static_cast<int>(h.random(t + 1)));
      h.sender().queue(packet);
      position += size;
    }
    scan.stream.clear();
    scan.finish(400000);
  }
  h.check(h.sender().rewinds() == 0, "correctable packets were dropped (%d rewinds)",
          h.sender().rewinds());
}

// R1: an uncorrectable last codeword with the next packet right behind it
CPN_TEST(rs_uncorrectable_r1) {
  ScanSession scan(h);
  setup_stream(scan, 20);
  scan.finish(100000);
  h.reg_write(REG_IRQ_ENABLE, 0x2);
  for (int round = 0; round < 4; ++round) {
    scan.add_patterns(24, 0.005, 0.0);
    std::vector<uint32_t> words = scan.stream;
    scan.stream.clear();
    int t = round % 2 ? 16 : 8;
    size_t half = words.size() / 2;
    TxPacket first;
    first.type = PKT_STREAM;
    first.rs = true;
    first.t = t;
    first.payload.assign(words.begin(), words.begin() + half);
    int codewords = (static_cast<int>(half) + rs_data_words(t)) / rs_data_words(t);
    first.rs_errors_in_codeword.assign(codewords, 0);
    first.rs_errors_in_codeword.back() = t + 1 + static_cast<int>(h.random(3));
    h.sender().queue(first);
    TxPacket second = first;
    second.rs_errors_in_codeword.clear();
    second.payload.assign(words.begin() + half, words.end());
    h.sender().queue(second);
    scan.finish(300000);
  }
  h.check(h.sender().rewinds() >= 1, "no uncorrectable codeword was flagged");
  h.check(h.irq_uncorrectable(), "irq_uncorrectable low after RS failures");
}

// R2: an RS-on packet followed at once by an RS-off one, and the reverse
CPN_TEST(rs_switch_r2) {
  ScanSession scan(h);
  setup_stream(scan, 20);
  scan.finish(100000);
  scan.add_patterns(60, 0.005, 0.0);
  size_t position = 0;
  int index = 0;
  while (position < scan.stream.size()) {
    size_t size = std::min<size_t>(index % 3 == 0 ? 300 : 1 + h.random(60), scan.stream.size() - position);
    TxPacket packet;
    packet.type = PKT_STREAM;
    packet.rs = index % 2 == 0;
    packet.t = index % 4 == 0 ? 16 : 3;
    if (packet.rs) packet.rs_errors_per_codeword = static_cast<int>(h.random(packet.t + 1));
    packet.payload.assign(scan.stream.begin() + position, scan.stream.begin() + position + size);
    packet.ack_req = h.chance(0.5);
    h.sender().queue(packet);
    position += size;
    ++index;
  }
  scan.stream.clear();
  scan.finish(400000);
  h.check(h.sender().rewinds() == 0, "clean packets dropped across RS switches");
}

// A last codeword of one data word, and a body ending exactly on a full codeword
CPN_TEST(rs_boundaries) {
  ScanSession scan(h);
  setup_stream(scan, 20);
  scan.finish(100000);
  for (int t : {1, 2, 15, 16}) {
    const int data = rs_data_words(t);
    scan.add_patterns(40, 0.0, 0.0);
    // Payload + CRC = k * D + 1 puts one word in the last codeword; k * D fills it exactly
    std::vector<int> sizes = {data, data - 1, 2 * data, 2 * data - 1, 0, 1, 3 * data - 1};
    h.info("t = %d, D = %d: bodies of one word past a codeword and of whole codewords", t, data);
    send_rs_stream(scan, t, sizes, t);
    scan.finish(300000);
  }
}

// Responses coded with RS at t = 16 and at an odd t
CPN_TEST(rs_responses) {
  ScanSession scan(h);
  setup_stream(scan, 12);
  for (int t : {16, 1, 5}) {
    h.info("responses with RS at t = %d", t);
    h.reg_write(REG_CTRL, ctrl_value(true, t));
    scan.add_patterns(10, 0.05, 0.0);
    scan.send_stream(0);
    TxPacket status;
    status.type = PKT_CONTROL;
    status.payload = {1};
    status.ack_req = true;
    h.sender().queue(status);
    scan.finish(300000);
  }
  h.info("RS t = 0 and 17 are refused by CTRL");
  RegResult bad = h.reg_access(REG_CTRL, true, ctrl_value(true, 17));
  h.check(bad.error, "CTRL write with RESP_T = 17 not answered with an error");
  h.reg_write(REG_CTRL, ctrl_value(false, 16));
  TxPacket status;
  status.type = PKT_CONTROL;
  status.payload = {1};
  h.sender().queue(status);
  h.sender().flush(50000);
}

// Longest packets with t errors in every codeword, back to back
CPN_TEST(rs_full_length) {
  ScanSession scan(h);
  setup_stream(scan, 40);
  scan.finish(100000);
  for (int t : {16, 1, 9}) {
    h.info("1,024-word STREAM packets at t = %d, %d errors in every codeword", t, t);
    while (scan.stream.size() < 4 * MAX_PAYLOAD_WORDS) scan.add_patterns(1, 0.001, 0.0);
    TxPacket form;
    form.rs = true;
    form.t = t;
    form.rs_errors_per_codeword = t;
    scan.send_stream(MAX_PAYLOAD_WORDS, form);
    h.sender().flush(200000);
  }
  scan.add_patterns(1, 0.0, 0.0);
  scan.send_stream(0);
  scan.finish(200000);
  h.check(h.sender().rewinds() == 0, "correctable packets were dropped (%d rewinds)", h.sender().rewinds());
}
