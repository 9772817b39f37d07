// Top-level bring-up tests

#include <fcntl.h>
#include <signal.h>
#include <sys/wait.h>
#include <unistd.h>

#include <cstdlib>
#include <fstream>
#include <map>
#include <sstream>

#include "cpn_harness.h"

using namespace cpn;

// Check the TAP, a register read and one packet of each response class
CPN_TEST(smoke) {
  if (!h.flight()) {
    h.info("reading IDCODE through the TAP");
    uint32_t idcode = h.tap_idcode();
    h.check(idcode == h.cfg().idcode, "IDCODE %08x, expected %08x", idcode, h.cfg().idcode);
  }

  h.info("reading register ID");
  uint32_t id = h.reg_read(0x000);
  h.check(id == h.cfg().idcode, "register ID %08x, expected %08x", id, h.cfg().idcode);

  h.info("sending a status request");
  auto status = h.request_status(20000);
  h.check(status.has_value(), "no STATUS response");

  h.info("sending a CONFIG with an ACK request and a STREAM with no active host");
  TxPacket config;
  config.type = PKT_CONFIG;
  config.payload = config_payload(1, h.cfg().bus_width, true, {});
  config.ack_req = true;
  h.sender().queue(config);
  TxPacket stream;
  stream.type = PKT_STREAM;
  stream.payload = {0x12345678};
  h.sender().queue(stream);
  h.sender().flush(50000);
}

// OpenOCD reads IDCODE and registers over remote_bitbang on a loopback port
CPN_TEST(tap_openocd) {
  int port = h.start_bitbang();
  if (!port) h.abort_test("no loopback port for remote_bitbang");
  const char* script = getenv("CPN_OPENOCD_SCRIPT");
  std::string script_path = script ? script : "../../dv/tests/cases/openocd_tap.tcl";
  std::string log_path = "openocd_" + std::to_string(h.seed()) + ".log";
  char port_command[64], idcode_command[64];
  snprintf(port_command, sizeof port_command, "set cpn_port %d", port);
  snprintf(idcode_command, sizeof idcode_command, "set cpn_idcode 0x%08x", h.cfg().idcode);
  h.info("starting OpenOCD on port %d with %s", port, script_path.c_str());
  pid_t child = fork();
  if (child == 0) {
    int log = open(log_path.c_str(), O_WRONLY | O_CREAT | O_TRUNC, 0644);
    dup2(log, 1);
    dup2(log, 2);
    execlp("openocd", "openocd", "-c", port_command, "-c", idcode_command, "-f",
           script_path.c_str(), static_cast<char*>(nullptr));
    _exit(127);
  }
  int status = 0;
  bool ended = h.wait_until([&] { return waitpid(child, &status, WNOHANG) == child; }, 5000000,
                            "OpenOCD to finish");
  if (!ended) {
    kill(child, SIGKILL);
    waitpid(child, &status, 0);
  }
  h.stop_bitbang();
  h.check(WIFEXITED(status) && WEXITSTATUS(status) == 0, "OpenOCD exited with status %d", status);

  // Check what the script printed
  std::ifstream log(log_path);
  std::string line;
  std::map<std::string, uint64_t> values;
  while (std::getline(log, line)) {
    if (line.rfind("CPN ", 0) != 0) continue;
    std::istringstream fields(line.substr(4));
    std::string name, value;
    fields >> name >> value;
    values[name] = std::stoull(value, nullptr, 16);
    h.info("OpenOCD: %s", line.c_str());
  }
  h.check(values["IDCODE"] == h.cfg().idcode, "IDCODE through OpenOCD %08lx",
          static_cast<unsigned long>(values["IDCODE"]));
  uint64_t done = 1ull << 32;
  h.check(values["REG_ACCESS"] == (done | h.cfg().idcode), "register ID through OpenOCD %012lx",
          static_cast<unsigned long>(values["REG_ACCESS"]));
  h.check(values["REG_WRITE"] == done, "CTRL write through OpenOCD %012lx",
          static_cast<unsigned long>(values["REG_WRITE"]));
  h.check(values["REG_CTRL"] == (done | 0x90), "CTRL read through OpenOCD %012lx",
          static_cast<unsigned long>(values["REG_CTRL"]));
}

// Register map basics through REG_ACCESS
CPN_TEST(regs_basic) {
  auto expect_read = [&](uint32_t address, uint32_t value, uint32_t mask, const char* name) {
    uint32_t data = h.reg_read(address);
    h.check((data & mask) == value, "%s reads %08x, expected %08x under mask %08x", name, data,
            value, mask);
  };
  expect_read(0x00, h.cfg().idcode, 0xFFFFFFFFu, "ID");
  // CTRL.RESP_RS reads one in the flight build
  const uint32_t resp_rs = h.flight() ? 1u : 0u;
  expect_read(0x04, (16u << 4) | resp_rs, 0xFFFFFFFFu, "CTRL after reset");
  expect_read(0x08, 0, 0xFFFFFFFFu, "SCRUB_INTERVAL");
  expect_read(0x20, 0, 0xFFFFFFFFu, "SEQ after reset");
  expect_read(0x14, 1u << 3, 1u << 3, "STATUS.NET_DRAINED when idle");

  h.info("CTRL write and read back, RESP_T out of range refused");
  h.reg_write(0x04, (5u << 4) | (1u << 12));
  expect_read(0x04, (5u << 4) | (1u << 12) | resp_rs, 0xFFFFFFFFu, "CTRL");
  RegResult zero_t = h.reg_access(0x04, true, 0);
  h.check(zero_t.error, "CTRL write with RESP_T = 0 not answered with an error");
  expect_read(0x04, (5u << 4) | (1u << 12) | resp_rs, 0xFFFFFFFFu, "CTRL after a refused write");
  h.reg_write(0x04, 16u << 4);

  h.info("unlisted address answered with an error and zero");
  RegResult missing = h.reg_access(0x0E * 4, false, 0);
  h.check(missing.error && missing.data == 0, "read of offset 0x0E: error %d data %08x",
          missing.error, missing.data);
  for (uint32_t offset : {0x0Au, 0x0Bu}) {
    RegResult flags = h.reg_access(offset * 4, false, 0);
    h.check(!flags.error && flags.data == 0, "WRAP_ERR read at offset 0x%02X: error %d data %08x",
            offset, flags.error, flags.data);
  }

  h.info("IRQ_ENABLE holds its value, ERR counters start at zero");
  h.reg_write(0x34, 0x5);
  expect_read(0x34, 0x5, 0x7, "IRQ_ENABLE");
  for (int cause = 1; cause <= 0xA; ++cause) expect_read(0x40 + 4 * cause, 0, 0xFFFF, "ERR counter");

  h.info("repair-register read of a macro that does not exist");
  h.wait_until([&] { return h.repair_ready(); }, 20000, "repair_ready");
  h.reg_write(0x80, 0x1FF);
  uint32_t flags = 0;
  for (int i = 0; i < 20 && !(flags & 1); ++i) flags = h.reg_read(0x84);
  h.check((flags & 1) && ((flags >> 4) & 3) == 3, "REPAIR_FLAGS %08x for macro 511", flags);

  h.info("mailbox: OFFER with nothing pushed is refused, CLEAR empties a packet");
  RegResult empty_offer = h.reg_access(0xA4, true, 1);
  h.check(empty_offer.error, "OFFER with LEVEL zero not answered with an error");
  h.reg_write(0xA0, 0x1234);
  expect_read(0xA8, 1, 0x1FF, "MBX_IN_STATUS.LEVEL after one push");
  h.reg_write(0xA4, 2);
  expect_read(0xA8, 0, 0x1FF, "MBX_IN_STATUS.LEVEL after CLEAR");
  RegResult empty_read = h.reg_access(0xB0, false, 0);
  h.check(empty_read.error && empty_read.data == 0, "MBX_OUT_DATA read with LEVEL zero");
}
