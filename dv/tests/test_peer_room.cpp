#include <algorithm>

#include "tb_p2p.h"
#include "tdy_rc_regs.h"

namespace tdy {

constexpr int PEER_READS_OPEN = 6;  // per source device
constexpr int CPU_OPEN = 12;        // reads and writes together
constexpr uint64_t ROOM_TRAFFIC_CYCLES = 60 * CYCLES_PER_US;  // per target
constexpr uint64_t PAGE_BYTES = 4096;
constexpr int ROOM_PAGES = 64;
constexpr uint64_t PEER_READ_AREA = 0x80000;
constexpr uint64_t CPU_READ_AREA = 0x40000;
constexpr uint64_t CPU_WRITE_AREA = 0x10000;
constexpr uint64_t ROOM_SETTLE = 60000;

// OWN READS AND PEER READS AT ONE PORT
// The devices of the other three ports keep up to six peer reads each open
// to an even port, while the CPU keeps up to 12 reads and writes open to it.
// The target's device answers 100 to 800 cycles late, in 64-byte or random
// splits, so own and peer reads compete for the room of the target's
// completion region. Port 0 is the target first, then port 2.

// Every page of the read areas gets its own delay and split
static void page_regions(Sim &sim, Endpoint &device, int pages, int min_delay, int max_delay) {
  device.regions.clear();
  for (uint64_t area : {PEER_READ_AREA, CPU_READ_AREA})
    for (int page = 0; page < pages; page++) {
      uint64_t lo = area + PAGE_BYTES * uint64_t(page);
      Behaviour split = sim.chance(0.5) ? Behaviour::SPLIT64 : Behaviour::DELAY;
      device.regions.push_back({lo, lo + PAGE_BYTES, split, sim.rand_range(min_delay, max_delay)});
    }
}

static void room_traffic(Sim &sim, PeerModel &peer, int target) {
  Endpoint &device = *sim.eps[target];
  const uint64_t base = port_mem_base(target);

  page_regions(sim, device, ROOM_PAGES, 100, 800);

  // peer reads inside one 64-byte block or up to 512 bytes, never across 4 KB
  uint64_t peer_sent = 0;
  auto peer_read = [&](int source) {
    uint64_t page = PEER_READ_AREA + PAGE_BYTES * sim.rand_range(0, ROOM_PAGES - 1);
    uint64_t start;
    int bytes;
    if (sim.chance(0.5)) {
      start = page + 64 * sim.rand_range(0, 63) + sim.rand_range(0, 63);
      bytes = int(sim.rand_range(1, 64 - start % 64));
    } else {
      start = page + sim.rand_range(0, PAGE_BYTES - 1);
      bytes = int(sim.rand_range(1, std::min<uint64_t>(512, page + PAGE_BYTES - start)));
    }
    if (sim.eps[source]->dma_read(base + start, bytes) >= 0) peer_sent++;
  };

  // CPU reads of up to 2 KB, four splits at most, so that 12 of them stay
  // well inside the port's 96 read splits, and writes of up to 256 bytes
  int cpu_open = 0;
  uint64_t cpu_reads = 0, cpu_writes = 0;
  auto cpu_access = [&] {
    std::shared_ptr<AxiTxn> txn;
    if (sim.chance(0.6)) {
      int beats = int(sim.rand_range(1, 32));
      uint64_t page = CPU_READ_AREA + PAGE_BYTES * sim.rand_range(0, ROOM_PAGES - 1);
      uint64_t start = page + 64 * sim.rand_range(0, 64 - uint64_t(beats));
      txn = axi_read(sim, uint8_t(0x40 + sim.rand_range(0, 7)), base + start, beats, 6);
      cpu_reads++;
    } else {
      int beats = int(sim.rand_range(1, 4));
      uint64_t start = CPU_WRITE_AREA + 0x100 * sim.rand_range(0, 255);
      txn = axi_write(sim, uint8_t(0x50 + sim.rand_range(0, 3)), base + start, beats, 6, 0.9);
      cpu_writes++;
    }
    cpu_open++;
    txn->done = [&](const AxiTxn &, const std::vector<Bytes> &, const std::vector<int> &) { cpu_open--; };
  };

  // The reduced build has no peer route, so there the CPU runs alone.
  uint64_t completed = peer.reads_completed, refused = peer.reads_refused;
  uint64_t end = sim.cycle + ROOM_TRAFFIC_CYCLES;
  sim.note(strf("port %d: traffic starts", target));
  while (sim.cycle < end) {
    if (sim.full_build)
      for (int source = 0; source < NUM_PORTS; source++)
        if (source != target && sim.eps[source]->dma_reads_open() < PEER_READS_OPEN) peer_read(source);
    while (cpu_open < CPU_OPEN) cpu_access();
    sim.step(sim.rand_range(1, 16));
  }

  wait_idle(sim, ROOM_SETTLE);
  sim.run_until([&] { return sim.ref->writes_drained(); }, ROOM_SETTLE, strf("CPU writes to reach port %d's device", target));
  peer.wait_idle(ROOM_SETTLE);
  wait_dma_idle(sim, ROOM_SETTLE);
  for (int p = 0; p < NUM_PORTS; p++) {
    uint32_t unc = regs_unc_status(sim, p), cor = regs_cor_status(sim, p);
    sim.check(unc == 0 && cor == 0, strf("port %d: UNC_STATUS %08x, COR_STATUS %08x, expected none", p, unc, cor));
  }
  completed = peer.reads_completed - completed;
  refused = peer.reads_refused - refused;
  sim.check(completed == peer_sent && refused == 0,
            strf("port %d: %llu of %llu peer reads completed by the device, %llu answered by the block", target,
                 (unsigned long long)completed, (unsigned long long)peer_sent, (unsigned long long)refused));
  sim.note(strf("port %d: %llu CPU reads and %llu CPU writes, %llu peer reads", target, (unsigned long long)cpu_reads,
                (unsigned long long)cpu_writes, (unsigned long long)peer_sent));
  device.regions.clear();
}

static void own_read_hold(Sim &sim) {
  setup_dma(sim);
  for (int p = 0; p < NUM_PORTS; p++) regs_set_mps(sim, p, 256, 4096);
  for (int p = 0; p < NUM_PORTS; p++) sim.eps[p]->completion_id = sim.ref->bridge[p].sec << 8;
  PeerModel peer(sim);
  for (int p = 0; p < NUM_PORTS; p++)
    for (int tag = 0; tag < 256; tag++)
      if (tag / 64 != p) sim.eps[p]->dma_tag_busy[tag] = true;
  for (int target : {0, 2}) room_traffic(sim, peer, target);
  if (!sim.full_build) return;
  peer.check_end();
  peer.check_memory();
  sim.note(peer.summary());
}

static RegisterTest reg_own_read_hold("own_read_hold", own_read_hold);

// OWN AND PEER READS AGAINST A SMALL POOL
// One port per seed (seeds 1 to 4 take ports 1, 3, 0 and 2) is the target of
// a random mix of own reads of up to 4 KB and peer reads of up to 4 KB from
// the other three ports, so single reads ask for up to the whole pool of 129
// lines and most of them wait for room. Every read must be answered once by
// the device, with the data of the reference models, and the traffic must
// drain without the watchdog.

constexpr int STRESS_PEER_OPEN = 4;   // per source device
constexpr int STRESS_CPU_OPEN = 8;
constexpr uint64_t STRESS_CYCLES = 100 * CYCLES_PER_US;
constexpr uint64_t STRESS_WATCHDOG = 1500000;
constexpr int STRESS_PAGES = 32;

static void room_stress(Sim &sim, PeerModel &peer, int target) {
  Endpoint &device = *sim.eps[target];
  const uint64_t base = port_mem_base(target);
  page_regions(sim, device, STRESS_PAGES, 50, 600);

  // a third of the peer reads whole pages, the rest from 4 bytes to 1 KB
  uint64_t peer_sent = 0, peer_bytes = 0;
  auto peer_read = [&](int source) {
    uint64_t page = PEER_READ_AREA + PAGE_BYTES * sim.rand_range(0, STRESS_PAGES - 1);
    uint64_t start;
    int bytes;
    if (sim.chance(0.33)) {
      start = page;
      bytes = int(PAGE_BYTES);
    } else {
      start = page + 4 * sim.rand_range(0, PAGE_BYTES / 4 - 1);
      bytes = int(4 * sim.rand_range(1, std::min<uint64_t>(256, (page + PAGE_BYTES - start) / 4)));
    }
    if (sim.eps[source]->dma_read(base + start, bytes) >= 0) {
      peer_sent++;
      peer_bytes += uint64_t(bytes);
    }
  };

  // own reads of 1 to 64 lines, a quarter of them whole pages
  int cpu_open = 0;
  uint64_t cpu_reads = 0, cpu_answered = 0, cpu_twice = 0, cpu_wait_max = 0;
  auto cpu_read = [&] {
    int beats = sim.chance(0.25) ? 64 : int(sim.rand_range(1, 64));
    uint64_t page = CPU_READ_AREA + PAGE_BYTES * sim.rand_range(0, STRESS_PAGES - 1);
    uint64_t start = page + 64 * sim.rand_range(0, 64 - uint64_t(beats));
    auto txn = axi_read(sim, uint8_t(0x60 + sim.rand_range(0, 7)), base + start, beats, 6);
    cpu_reads++;
    cpu_open++;
    auto answers = std::make_shared<int>(0);
    uint64_t issued = sim.cycle;
    txn->done = [&, answers, issued](const AxiTxn &, const std::vector<Bytes> &, const std::vector<int> &) {
      cpu_wait_max = std::max(cpu_wait_max, sim.cycle - issued);
      if ((*answers)++) cpu_twice++;
      cpu_answered++;
      cpu_open--;
    };
  };

  uint64_t completed = peer.reads_completed, refused = peer.reads_refused;
  uint64_t end = sim.cycle + STRESS_CYCLES;
  while (sim.cycle < end) {
    if (sim.full_build)
      for (int source = 0; source < NUM_PORTS; source++)
        if (source != target && sim.eps[source]->dma_reads_open() < STRESS_PEER_OPEN) peer_read(source);
    while (cpu_open < STRESS_CPU_OPEN) cpu_read();
    sim.step(sim.rand_range(1, 24));
  }

  wait_idle(sim, ROOM_SETTLE);
  peer.wait_idle(ROOM_SETTLE);
  wait_dma_idle(sim, ROOM_SETTLE);
  for (int p = 0; p < NUM_PORTS; p++) {
    uint32_t unc = regs_unc_status(sim, p), cor = regs_cor_status(sim, p);
    sim.check(unc == 0 && cor == 0, strf("port %d: UNC_STATUS %08x, COR_STATUS %08x, expected none", p, unc, cor));
  }
  completed = peer.reads_completed - completed;
  refused = peer.reads_refused - refused;
  sim.check(completed == peer_sent && refused == 0,
            strf("port %d: %llu of %llu peer reads completed by the device, %llu answered by the block, expected all by the "
                 "device",
                 target, (unsigned long long)completed, (unsigned long long)peer_sent, (unsigned long long)refused));
  sim.check(cpu_answered == cpu_reads && cpu_twice == 0,
            strf("port %d: %llu answers to %llu own reads, %llu answered twice", target, (unsigned long long)cpu_answered,
                 (unsigned long long)cpu_reads, (unsigned long long)cpu_twice));
  sim.note(strf("port %d: %llu own reads, the slowest answered %llu cycles after it was submitted; %llu peer reads of %llu "
                "bytes",
                target, (unsigned long long)cpu_reads, (unsigned long long)cpu_wait_max, (unsigned long long)peer_sent,
                (unsigned long long)peer_bytes));
  device.regions.clear();
}

static void own_peer_room_stress(Sim &sim) {
  watchdog(sim, STRESS_WATCHDOG);
  setup_dma(sim);
  for (int p = 0; p < NUM_PORTS; p++) regs_set_mps(sim, p, 256, 4096);
  for (int p = 0; p < NUM_PORTS; p++) sim.eps[p]->completion_id = sim.ref->bridge[p].sec << 8;
  PeerModel peer(sim);
  for (int p = 0; p < NUM_PORTS; p++)
    for (int tag = 0; tag < 256; tag++)
      if (tag / 64 != p) sim.eps[p]->dma_tag_busy[tag] = true;
  const int targets[4] = {1, 3, 0, 2};
  int target = targets[(sim.options.seed + 3) % 4];
  sim.note(strf("seed %llu: port %d is the target", (unsigned long long)sim.options.seed, target));
  room_stress(sim, peer, target);
  if (!sim.full_build) return;
  peer.check_end();
  peer.check_memory();
  sim.note(peer.summary());
}

static RegisterTest reg_own_peer_room_stress("own_peer_room_stress", own_peer_room_stress);

}  // namespace tdy
