#include <sys/wait.h>
#include <unistd.h>

#include <algorithm>
#include <cstdarg>
#include <cstring>

#include "tb.h"

namespace tdy {

std::string strf(const char *fmt, ...) {
  char buffer[1024];
  va_list args;
  va_start(args, fmt);
  vsnprintf(buffer, sizeof buffer, fmt, args);
  va_end(args);
  return buffer;
}

void fail(const std::string &why) { throw TestFail(why); }

std::string hex(const Bytes &bytes) {
  std::string out;
  out.reserve(bytes.size() * 2);
  static const char digits[] = "0123456789abcdef";
  for (uint8_t b : bytes) {
    out += digits[b >> 4];
    out += digits[b & 15];
  }
  return out;
}

// CRC

static uint8_t reverse8(uint8_t value) {
  uint8_t out = 0;
  for (int i = 0; i < 8; i++)
    if (value & (1 << i)) out |= 0x80 >> i;
  return out;
}

// Bit-serial form of the link CRC: bit 0 of every byte enters first and the
// register shifts toward bit 31. The complemented remainder is sent with its
// bits reversed inside each byte, remainder bits 31:24 in the first byte.
static uint32_t lcrc_update(uint32_t reg, uint8_t byte) {
  for (int i = 0; i < 8; i++) {
    uint32_t feedback = ((reg >> 31) ^ (byte >> i)) & 1;
    reg <<= 1;
    if (feedback) reg ^= 0x04C11DB7u;
  }
  return reg;
}

uint32_t lcrc32(uint16_t seq, const uint8_t *tlp, size_t len) {
  uint32_t reg = 0xFFFFFFFFu;
  reg = lcrc_update(reg, (seq >> 8) & 0x0F);
  reg = lcrc_update(reg, seq & 0xFF);
  for (size_t i = 0; i < len; i++) reg = lcrc_update(reg, tlp[i]);
  return ~reg;
}

Bytes lcrc_bytes(uint32_t crc) {
  return {reverse8(crc >> 24), reverse8(crc >> 16), reverse8(crc >> 8), reverse8(crc)};
}

// DLLP CRC with polynomial 100Bh, fed bit 0 first; the complement of the
// bit-reversed remainder goes out low byte first.
uint16_t dllp_crc16(const uint8_t *content) {
  uint16_t reg = 0xFFFF;
  for (int byte = 0; byte < 4; byte++)
    for (int i = 0; i < 8; i++) {
      uint16_t feedback = ((reg >> 15) ^ (content[byte] >> i)) & 1;
      reg <<= 1;
      if (feedback) reg ^= 0x100B;
    }
  uint16_t reversed = 0;
  for (int i = 0; i < 16; i++)
    if (reg & (1u << i)) reversed |= 0x8000u >> i;
  return ~reversed;
}

// TLP

TlpKind Tlp::kind() const {
  bool data = fmt & 2;
  switch (type) {
    case 0x00:
      return data ? K_MWR : K_MRD;
    case 0x02:
      return data ? K_IOWR : K_IORD;
    case 0x04:
      return data ? K_CFG0_WR : K_CFG0_RD;
    case 0x05:
      return data ? K_CFG1_WR : K_CFG1_RD;
    case 0x0A:
    case 0x0B:
      return data ? K_CPLD : K_CPL;
    default:
      return (type & 0x18) == 0x10 ? K_MSG : K_OTHER;
  }
}

FcType Tlp::fc_type() const {
  switch (kind()) {
    case K_MWR:
    case K_MSG:
      return FC_P;
    case K_CPL:
    case K_CPLD:
      return FC_CPL;
    default:
      return FC_NP;
  }
}

Bytes Tlp::pack() const {
  Bytes out(12, 0);
  bool four_dw = fmt & 1;
  if (four_dw) out.resize(16, 0);
  out[0] = (fmt << 5) | (type & 0x1F);
  out[1] = (((tag >> 9) & 1) << 7) | ((tc & 7) << 4) | (((tag >> 8) & 1) << 3) | (((attr >> 2) & 1) << 2);
  out[2] = (td << 7) | (ep << 6) | ((attr & 3) << 4) | ((at & 3) << 2) | ((length >> 8) & 3);
  out[3] = length & 0xFF;
  TlpKind k = kind();
  if (k == K_CPL || k == K_CPLD) {
    out[4] = completer_id >> 8;
    out[5] = completer_id;
    out[6] = (status << 5) | (bcm << 4) | ((byte_count >> 8) & 0xF);
    out[7] = byte_count & 0xFF;
    out[8] = requester_id >> 8;
    out[9] = requester_id;
    out[10] = tag & 0xFF;
    out[11] = lower_addr & 0x7F;
  } else {
    out[4] = requester_id >> 8;
    out[5] = requester_id;
    out[6] = tag & 0xFF;
    out[7] = (last_be << 4) | (first_be & 0xF);
    if (k == K_CFG0_RD || k == K_CFG0_WR || k == K_CFG1_RD || k == K_CFG1_WR) {
      out[8] = cfg_bus;
      out[9] = (cfg_dev << 3) | cfg_fn;
      out[10] = (cfg_reg >> 8) & 0xF;
      out[11] = cfg_reg & 0xFC;
    } else if (four_dw) {
      for (int i = 0; i < 8; i++) out[8 + i] = addr >> (56 - 8 * i);
      out[15] &= 0xFC;
    } else {
      for (int i = 0; i < 4; i++) out[8 + i] = addr >> (24 - 8 * i);
      out[11] &= 0xFC;
    }
  }
  out.insert(out.end(), payload.begin(), payload.end());
  Bytes front;
  for (uint32_t dw : prefixes)
    for (int i = 0; i < 4; i++) front.push_back(uint8_t(dw >> (24 - 8 * i)));
  out.insert(out.begin(), front.begin(), front.end());
  return out;
}

Tlp Tlp::unpack(const Bytes &b, bool strict) {
  size_t skip = 0;
  while (skip + 4 <= b.size() && (b[skip] >> 5) == PREFIX_FMT) skip += 4;
  if (skip) {
    Tlp t = unpack(Bytes(b.begin() + skip, b.end()), strict);
    for (size_t at = 0; at < skip; at += 4)
      t.prefixes.push_back(uint32_t(b[at] << 24 | b[at + 1] << 16 | b[at + 2] << 8 | b[at + 3]));
    return t;
  }
  Tlp t;
  if (b.size() < 12) fail(strf("TLP of %zu bytes is shorter than a header", b.size()));
  t.fmt = b[0] >> 5;
  t.type = b[0] & 0x1F;
  t.tag = (((b[1] >> 7) & 1) << 9) | (((b[1] >> 3) & 1) << 8);
  t.attr = (((b[1] >> 2) & 1) << 2) | ((b[2] >> 4) & 3);
  t.tc = (b[1] >> 4) & 7;
  t.at = (b[2] >> 2) & 3;
  t.td = b[2] >> 7;
  t.ep = (b[2] >> 6) & 1;
  t.length = ((b[2] & 3) << 8) | b[3];
  size_t header = (t.fmt & 1) ? 16 : 12;
  TlpKind k = t.kind();
  if (k == K_CPL || k == K_CPLD) {
    t.completer_id = (b[4] << 8) | b[5];
    t.status = b[6] >> 5;
    t.bcm = (b[6] >> 4) & 1;
    t.byte_count = ((b[6] & 0xF) << 8) | b[7];
    t.requester_id = (b[8] << 8) | b[9];
    t.tag |= b[10];
    t.lower_addr = b[11] & 0x7F;
  } else {
    t.requester_id = (b[4] << 8) | b[5];
    t.tag |= b[6];
    t.last_be = b[7] >> 4;
    t.first_be = b[7] & 0xF;
    if (k == K_CFG0_RD || k == K_CFG0_WR || k == K_CFG1_RD || k == K_CFG1_WR) {
      t.cfg_bus = b[8];
      t.cfg_dev = b[9] >> 3;
      t.cfg_fn = b[9] & 7;
      t.cfg_reg = ((b[10] & 0xF) << 8) | (b[11] & 0xFC);
    } else if (header == 16) {
      if (b.size() < 16) fail("4-DW TLP shorter than its header");
      for (int i = 0; i < 8; i++) t.addr = (t.addr << 8) | b[8 + i];
      t.addr &= ~3ull;
    } else {
      for (int i = 0; i < 4; i++) t.addr = (t.addr << 8) | b[8 + i];
      t.addr &= ~3ull;
    }
  }
  size_t digest = t.td ? 4 : 0;
  size_t payload = t.data_dws() * 4;
  if (!strict) {
    size_t have = b.size() > header ? b.size() - header : 0;
    t.payload.assign(b.begin() + header, b.begin() + header + std::min(have, payload));
    return t;
  }
  if (b.size() != header + payload + digest)
    fail(strf("TLP size %zu does not match header %zu, payload %zu and digest %zu (%s)", b.size(), header, payload,
              digest, hex(b).c_str()));
  t.payload.assign(b.begin() + header, b.begin() + header + payload);
  return t;
}

std::string Tlp::str() const {
  static const char *names[] = {"MRd", "MWr", "CfgRd0", "CfgWr0", "CfgRd1", "CfgWr1", "IORd", "IOWr", "Cpl", "CplD", "Msg", "?"};
  TlpKind k = kind();
  if (k == K_CPL || k == K_CPLD)
    return strf("%s req %04x tag %03x status %d bc %d la %02x len %d ep %d", names[k], requester_id, tag, status,
                byte_count, lower_addr, length, ep);
  if (k >= K_CFG0_RD && k <= K_CFG1_WR)
    return strf("%s req %04x tag %03x %02x:%02x.%d reg %03x be %x", names[k], requester_id, tag, cfg_bus, cfg_dev, cfg_fn,
                cfg_reg, first_be);
  return strf("%s req %04x tag %03x addr %llx len %d be %x/%x", names[k], requester_id, tag, (unsigned long long)addr,
              length, first_be, last_be);
}

// FRAMING

Packet frame_tlp(uint16_t seq, const Bytes &tlp) {
  Packet p;
  size_t dws = 1 + tlp.size() / 4 + 1;
  p.bytes = {uint8_t(((dws & 0xF) << 4) | 0xF), uint8_t((dws >> 4) & 0x7F), uint8_t((seq >> 8) & 0xF),
             uint8_t(seq & 0xFF)};
  p.bytes.insert(p.bytes.end(), tlp.begin(), tlp.end());
  Bytes crc = lcrc_bytes(lcrc32(seq, tlp.data(), tlp.size()));
  p.bytes.insert(p.bytes.end(), crc.begin(), crc.end());
  return p;
}

Packet frame_dllp(const uint8_t content[4]) {
  Packet p;
  p.dllp = true;
  p.bytes.assign(content, content + 4);
  uint16_t crc = dllp_crc16(content);
  p.bytes.push_back(crc & 0xFF);
  p.bytes.push_back(crc >> 8);
  return p;
}

uint16_t stp_seq(const Bytes &frame) { return ((frame[2] & 0xF) << 8) | frame[3]; }

// TOP PORT ACCESS

void set_bit(CData &word, int bit, bool value) {
  if (value)
    word |= (1u << bit);
  else
    word &= ~(1u << bit);
}

bool get_bit(uint64_t word, int bit) { return (word >> bit) & 1; }

// FORKED RUNS

// The copy sends a fixed record, then the body's bytes.
struct ForkRecord {
  uint64_t errors = 0, assert_failures = 0, cycle = 0, length = 0;
  int done = 0;
  char reason[480] = {};
};

static void write_all(int fd, const void *data, size_t size) {
  const char *p = static_cast<const char *>(data);
  while (size) {
    ssize_t n = write(fd, p, size);
    if (n <= 0) return;
    p += n;
    size -= size_t(n);
  }
}

static bool read_all(int fd, void *data, size_t size) {
  char *p = static_cast<char *>(data);
  while (size) {
    ssize_t n = read(fd, p, size);
    if (n <= 0) return false;
    p += n;
    size -= size_t(n);
  }
  return true;
}

std::string run_forked(Sim &sim, const std::string &what, const std::function<std::string()> &body) {
  fflush(stdout);
  fflush(stderr);
  int fds[2];
  if (pipe(fds) != 0) fail(what + ": pipe failed");
  pid_t pid = fork();
  if (pid < 0) fail(what + ": fork failed");
  if (pid == 0) {
    close(fds[0]);
    sim.stop_trace();
    printf("  forked copy for %s from cycle %llu\n", what.c_str(), (unsigned long long)sim.cycle);
    ForkRecord record;
    std::string out;
    uint64_t errors_before = sim.errors, asserts_before = sim.assert_failures;
    try {
      out = body();
      record.done = 1;
    } catch (const TestFail &e) {
      snprintf(record.reason, sizeof record.reason, "%s", e.what());
    } catch (const std::exception &e) {
      snprintf(record.reason, sizeof record.reason, "exception: %s", e.what());
    }
    if (record.done && sim.ctx->gotError()) {
      record.done = 0;
      snprintf(record.reason, sizeof record.reason, "RTL assertion failed");
    }
    record.errors = sim.errors - errors_before;
    record.assert_failures = sim.assert_failures - asserts_before;
    record.cycle = sim.cycle;
    record.length = out.size();
    printf("  forked copy for %s ended at cycle %llu\n", what.c_str(), (unsigned long long)sim.cycle);
    fflush(stdout);
    write_all(fds[1], &record, sizeof record);
    write_all(fds[1], out.data(), out.size());
    close(fds[1]);
    _exit(0);
  }
  close(fds[1]);
  ForkRecord record;
  std::string out;
  bool whole = read_all(fds[0], &record, sizeof record);
  if (whole) {
    out.resize(record.length);
    whole = read_all(fds[0], &out[0], out.size());
  }
  close(fds[0]);
  int status = 0;
  waitpid(pid, &status, 0);
  if (!whole || !WIFEXITED(status) || WEXITSTATUS(status) != 0)
    fail(strf("%s: the forked copy ended without its result (status %d)", what.c_str(), status));
  sim.errors += record.errors;
  sim.assert_failures += record.assert_failures;
  if (!record.done) fail(strf("%s, in the forked copy at cycle %llu: %s", what.c_str(), (unsigned long long)record.cycle, record.reason));
  if (record.errors) sim.note(strf("%s: %llu check(s) failed in the forked copy", what.c_str(), (unsigned long long)record.errors));
  return out;
}

}  // namespace tdy

