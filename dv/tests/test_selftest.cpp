#include "tb.h"

namespace tdy {

// Checks of the harness itself, with no traffic through the block. The CRC
// values were computed with zlib.crc32 and with cocotbext-pcie's Dllp.pack_crc.
static void tb_selftest(Sim &sim) {
  Bytes tlp;
  for (int i = 1; i <= 12; i++) tlp.push_back(uint8_t(i));
  Bytes lcrc = lcrc_bytes(lcrc32(0x123, tlp.data(), tlp.size()));
  sim.check(hex(lcrc) == "b0bf8aab", "LCRC of the reference vector is " + hex(lcrc));

  uint8_t ack[4] = {0x00, 0x00, 0x01, 0x23};
  Packet dllp = frame_dllp(ack);
  sim.check(hex(dllp.bytes) == "00000123e285", "Ack 123h packs as " + hex(dllp.bytes));

  // header round trips
  Tlp read;
  read.fmt = 1;
  read.type = 0x00;
  read.tag = 0x2A5;
  read.length = 128;
  read.requester_id = 0x0018;
  read.first_be = 0xE;
  read.last_be = 0x3;
  read.addr = 0x123456789ABCull;
  Tlp back = Tlp::unpack(read.pack());
  sim.check(back.addr == read.addr && back.tag == read.tag && back.length == read.length && back.first_be == 0xE &&
                back.last_be == 0x3 && back.kind() == K_MRD,
            "MRd round trip: " + back.str());

  Tlp cpl;
  cpl.fmt = 2;
  cpl.type = 0x0A;
  cpl.tag = 0x3FF;
  cpl.status = CPL_SC;
  cpl.byte_count = 0xABC;
  cpl.lower_addr = 0x44;
  cpl.requester_id = 0x0010;
  cpl.completer_id = 0x1000;
  cpl.length = 1;
  cpl.payload = {1, 2, 3, 4};
  back = Tlp::unpack(cpl.pack());
  sim.check(back.tag == 0x3FF && back.byte_count == 0xABC && back.lower_addr == 0x44 && back.kind() == K_CPLD &&
                back.payload == cpl.payload,
            "CplD round trip: " + back.str());

  Packet frame = frame_tlp(0xABC, cpl.pack());
  size_t dws = frame.bytes.size() / 4;
  sim.check((frame.bytes[0] & 0xF) == 0xF && ((frame.bytes[0] >> 4) | ((frame.bytes[1] & 0x7F) << 4)) == dws &&
                stp_seq(frame.bytes) == 0xABC,
            "STP token " + hex(Bytes(frame.bytes.begin(), frame.bytes.begin() + 4)));

  // AXI lane arithmetic of a narrow unaligned burst
  AxiTxn narrow;
  narrow.addr = 0x1003;
  narrow.size = 2;
  narrow.len = 2;
  sim.check(beat_lanes(narrow, 0) == 0x8ull && beat_lanes(narrow, 1) == 0xF0ull && beat_addr(narrow, 2) == 0x1008,
            "narrow burst lanes");
}

static RegisterTest reg_tb_selftest("tb_selftest", tb_selftest);

}  // namespace tdy

namespace tdy {

// Two endpoint link layers back to back over a lossy channel. One side sends
// memory reads, the other completes them, so every request and every
// completion must arrive exactly once and in order.
static void tb_dll_loopback(Sim &sim) {
  Endpoint &requester = *sim.eps[0];
  Endpoint &completer = *sim.eps[1];
  requester.on_request = nullptr;
  completer.on_request = nullptr;
  requester.on_sent = completer.on_sent = nullptr;
  completer.finite_credits = true;
  completer.config[0x04] = 0x02;
  completer.config[0x13] = 0x80;  // BAR0 at 8000_0000h
  requester.link_up();
  completer.link_up();

  const int requests = 300;
  for (int i = 0; i < requests; i++) {
    Tlp read;
    read.fmt = 0;
    read.type = 0x00;
    read.tag = i & 0xFF;
    read.length = 32;
    read.first_be = read.last_be = 0xF;
    read.requester_id = 0x0100;
    read.addr = 0x80000000ull + 0x80 * i;
    requester.queue_tlp(read);
  }

  int seen_requests = 0;
  uint64_t completion_bytes = 0;
  completer.on_request = [&](int, const Tlp &tlp) {
    sim.check(tlp.kind() == K_MRD && (tlp.tag & 0xFF) == (seen_requests & 0xFF), "request out of order: " + tlp.str());
    seen_requests++;
  };
  requester.on_completion = [&](int, const Tlp &tlp) {
    if (tlp.kind() == K_CPLD) completion_bytes += tlp.payload.size();
  };

  struct InFlight {
    uint64_t due;
    Packet packet;
    Endpoint *to;
  };
  std::deque<InFlight> wire;
  double budget[2] = {};
  Endpoint *ends[2] = {&requester, &completer};
  uint64_t corrupted = 0, dropped = 0;
  for (uint64_t n = 0; n < 400000 && completion_bytes < uint64_t(requests) * 128; n++) {
    sim.cycle++;
    for (int side = 0; side < 2; side++) {
      ends[side]->tick();
      budget[side] = std::min(budget[side] + 24.6, 64.0);
      Packet packet;
      if (budget[side] >= 0 && ends[side]->pull(packet)) {
        budget[side] -= packet.dllp ? 8 : packet.bytes.size();
        if (packet.dllp && sim.chance(0.05)) {
          dropped++;
          continue;
        }
        if (!packet.dllp && sim.chance(0.02)) {
          packet.bytes[4 + sim.rand_range(0, packet.bytes.size() - 5)] ^= 0x10;
          corrupted++;
        }
        wire.push_back({sim.cycle + 40, packet, ends[1 - side]});
      }
    }
    while (!wire.empty() && wire.front().due <= sim.cycle) {
      InFlight f = wire.front();
      wire.pop_front();
      if (f.packet.dllp || f.to->dl_state >= 2) {
        // DLLP CRC errors are never injected here, so a bad one is a model fault.
        f.to->receive(f.packet);
      }
    }
  }
  sim.note(strf("%d requests, %llu completion bytes, %llu TLPs corrupted, %llu DLLPs dropped, %llu + %llu replays",
                seen_requests, (unsigned long long)completion_bytes, (unsigned long long)corrupted,
                (unsigned long long)dropped, (unsigned long long)requester.replays, (unsigned long long)completer.replays));
  // link state of both sides when something went missing
  bool complete = seen_requests == requests && completion_bytes == uint64_t(requests) * 128;
  for (Endpoint *e : ends)
    if (!complete)
      sim.note(strf("dl %d next_seq %d ackd %d replay %zu tl_out %zu next_rcv %d np limit %u consumed %u", e->dl_state,
                    e->next_seq, e->ackd_seq, e->replay.size(), e->tl_out.size(), e->next_rcv, e->peer_hdr_limit[1],
                    e->hdr_consumed[1]));
  sim.check(seen_requests == requests, strf("%d of %d requests arrived", seen_requests, requests));
  sim.check(completion_bytes == uint64_t(requests) * 128, "completion bytes missing or duplicated");
  sim.check(corrupted > 0 && dropped > 0, "no error was injected");
}

static RegisterTest reg_tb_dll_loopback("tb_dll_loopback", tb_dll_loopback);

}  // namespace tdy
