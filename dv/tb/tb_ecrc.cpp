#include <array>

#include "tb.h"

namespace tdy {

// ECRC
// Table form of the reflected CRC-32, written apart from the bit-serial LCRC
// in tb_util.cpp so that the two do not share a mistake.
static const std::array<uint32_t, 256> &crc_table() {
  static const std::array<uint32_t, 256> table = [] {
    std::array<uint32_t, 256> t{};
    for (uint32_t n = 0; n < 256; n++) {
      uint32_t c = n;
      for (int k = 0; k < 8; k++) c = (c & 1) ? 0xEDB88320u ^ (c >> 1) : c >> 1;
      t[n] = c;
    }
    return t;
  }();
  return table;
}

static uint32_t crc32_reflected(const uint8_t *data, size_t len, size_t type_byte, size_t ep_byte) {
  const auto &table = crc_table();
  uint32_t crc = 0xFFFFFFFFu;
  for (size_t i = 0; i < len; i++) {
    uint8_t byte = data[i];
    if (i == type_byte) byte |= 0x01;  // Type bit 0
    if (i == ep_byte) byte |= 0x40;    // EP
    crc = table[(crc ^ byte) & 0xFF] ^ (crc >> 8);
  }
  return ~crc;
}

uint32_t crc32_check_value() {
  static const uint8_t text[] = "123456789";
  return crc32_reflected(text, 9, SIZE_MAX, SIZE_MAX);
}

uint32_t ecrc32(const uint8_t *tlp, size_t len) { return crc32_reflected(tlp, len, 0, 2); }

// The digest goes out low byte first, in the form of the LCRC.
void ecrc_append(Bytes &tlp, bool corrupt) {
  tlp[2] |= 0x80;
  uint32_t crc = ecrc32(tlp.data(), tlp.size());
  if (corrupt) crc ^= 0x00010000u;
  for (int i = 0; i < 4; i++) tlp.push_back(uint8_t(crc >> (8 * i)));
}

bool ecrc_good(const Bytes &tlp) {
  if (tlp.size() < 16 || !(tlp[2] & 0x80)) return false;
  size_t body = tlp.size() - 4;
  uint32_t sent = 0;
  for (int i = 0; i < 4; i++) sent |= uint32_t(tlp[body + i]) << (8 * i);
  return sent == ecrc32(tlp.data(), body);
}

// Every TLP from the block with TD set must carry a good digest, and the
// endpoint's mode says whether TD must be set or clear.
void Endpoint::check_digest(const Bytes &tlp) {
  bool td = tlp[2] & 0x80;
  Tlp t = Tlp::unpack(tlp, false);
  std::string what = strf("port %d: %s", port, t.str().c_str());
  if (td) {
    digests_seen++;
    if (!ecrc_good(tlp)) {
      digests_bad++;
      sim.check(false, strf("%s: digest %s, expected %08x", what.c_str(), hex(Bytes(tlp.end() - 4, tlp.end())).c_str(),
                            ecrc32(tlp.data(), tlp.size() - 4)));
    }
  } else {
    digests_absent++;
  }
  if (ecrc_expect >= 0 && td != bool(ecrc_expect))
    sim.check(false, strf("%s: TD %d, expected %d", what.c_str(), td, ecrc_expect));
}

}  // namespace tdy
