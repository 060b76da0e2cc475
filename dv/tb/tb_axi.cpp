#include "tb.h"

namespace tdy {

uint64_t beat_addr(const AxiTxn &txn, int beat) {
  uint64_t bytes = 1ull << txn.size;
  if (beat == 0) return txn.addr;
  return (txn.addr & ~(bytes - 1)) + beat * bytes;
}

uint64_t beat_lanes(const AxiTxn &txn, int beat) {
  uint64_t bytes = 1ull << txn.size;
  uint64_t addr = beat_addr(txn, beat);
  uint64_t aligned = addr & ~(bytes - 1);
  uint64_t lanes = 0;
  for (uint64_t a = addr; a < aligned + bytes; a++) lanes |= 1ull << (a % AXI_BYTES);
  return lanes;
}

// CPU DRIVER

AxiCpu::AxiCpu(Sim &sim) : sim_(sim) {}

void AxiCpu::reset_model() {
  ar_queue_.clear();
  aw_queue_.clear();
  w_queue_.clear();
  reads_.clear();
  writes_.clear();
  b_wait_.clear();
  ar_valid_ = aw_valid_ = w_valid_ = false;
  reads_out_ = writes_out_ = 0;
}

void AxiCpu::submit(const std::shared_ptr<AxiTxn> &txn) {
  if (txn->write)
    aw_queue_.push_back(txn);
  else
    ar_queue_.push_back(txn);
}

bool AxiCpu::w_held() const {
  const AxiTxn &a = *w_queue_.front().first;
  return a.w_hold && a.w_hold();
}

bool AxiCpu::idle() const {
  return ar_queue_.empty() && aw_queue_.empty() && w_queue_.empty() && reads_out_ == 0 && writes_out_ == 0;
}

void AxiCpu::drive() {
  Vtdy_rc &t = *sim_.top;
  if (sim_.in_reset) {
    ar_valid_ = aw_valid_ = w_valid_ = false;
  } else {
    if (!ar_valid_ && !ar_queue_.empty() && reads_out_ < size_t(max_reads) && !sim_.chance(valid_gap)) {
      const AxiTxn &a = *ar_queue_.front();
      ar_valid_ = true;
      t.i_s_arid = a.id;
      t.i_s_araddr = a.addr;
      t.i_s_arlen = a.len;
      t.i_s_arsize = a.size;
      t.i_s_arburst = 1;
    }
    if (!aw_valid_ && !aw_queue_.empty() && writes_out_ < size_t(max_writes) && !sim_.chance(valid_gap)) {
      const AxiTxn &a = *aw_queue_.front();
      aw_valid_ = true;
      t.i_s_awid = a.id;
      t.i_s_awaddr = a.addr;
      t.i_s_awlen = a.len;
      t.i_s_awsize = a.size;
      t.i_s_awburst = 1;
    }
    if (!w_valid_ && !w_queue_.empty() && !w_held() && !sim_.chance(valid_gap)) {
      const AxiTxn &a = *w_queue_.front().first;
      int beat = w_queue_.front().second;
      w_valid_ = true;
      for (int i = 0; i < AXI_BYTES; i++) set_wide_byte(t.i_s_wdata, i, a.wdata[beat][i]);
      t.i_s_wstrb = a.wstrb[beat];
      t.i_s_wlast = beat == a.len;
    }
  }
  t.i_s_arvalid = ar_valid_;
  t.i_s_awvalid = aw_valid_;
  t.i_s_wvalid = w_valid_;
  t.i_s_arlock = t.i_s_awlock = 0;
  t.i_s_arcache = t.i_s_awcache = 0;
  t.i_s_arprot = t.i_s_awprot = 0;
  r_ready_ = !sim_.in_reset && !sim_.chance(r_backpressure);
  b_ready_ = !sim_.in_reset && !sim_.chance(b_backpressure);
  t.i_s_rready = r_ready_;
  t.i_s_bready = b_ready_;
}

void AxiCpu::sample() {
  Vtdy_rc &t = *sim_.top;

  // ACCEPTED REQUESTS
  if (ar_valid_ && t.o_s_arready) {
    auto txn = ar_queue_.front();
    ar_queue_.pop_front();
    ar_valid_ = false;
    txn->issue_cycle = sim_.cycle;
    reads_[txn->id].push_back(txn);
    reads_out_++;
    if (sim_.options.verbose)
      sim_.note(strf("AR id %02x addr %llx len %d size %d", txn->id, (unsigned long long)txn->addr, txn->len, txn->size));
    if (on_issue) on_issue(txn);
  }
  if (aw_valid_ && t.o_s_awready) {
    auto txn = aw_queue_.front();
    aw_queue_.pop_front();
    aw_valid_ = false;
    txn->issue_cycle = sim_.cycle;
    writes_[txn->id].push_back(txn);
    writes_out_++;
    if (sim_.options.verbose)
      sim_.note(strf("AW id %02x addr %llx len %d size %d", txn->id, (unsigned long long)txn->addr, txn->len, txn->size));
    for (int beat = 0; beat <= txn->len; beat++) w_queue_.push_back({txn, beat});
    if (on_issue) on_issue(txn);
  }
  if (w_valid_ && t.o_s_wready) {
    w_queue_.pop_front();
    w_valid_ = false;
  }

  // READ DATA
  if (t.o_s_rvalid && r_ready_) {
    uint8_t id = t.o_s_rid;
    auto &queue = reads_[id];
    Bytes data(AXI_BYTES);
    for (int i = 0; i < AXI_BYTES; i++) data[i] = get_wide_byte(t.o_s_rdata, i);
    if (queue.empty()) {
      sim_.check(false, strf("R beat with ID %02x and no read outstanding", id));
    } else {
      auto txn = queue.front();
      txn->rdata.push_back(data);
      txn->resp.push_back(t.o_s_rresp);
      bool last = txn->rdata.size() == size_t(txn->len) + 1;
      if (bool(t.o_s_rlast) != last)
        sim_.check(false, strf("ID %02x: rlast %d on beat %zu of %d", id, t.o_s_rlast, txn->rdata.size(), txn->len + 1));
      sim_.ref->on_r(id, data, t.o_s_rresp, t.o_s_rlast);
      if (last) {
        if (sim_.options.verbose) sim_.note(strf("R  id %02x resp %d", id, t.o_s_rresp));
        queue.pop_front();
        reads_out_--;
        if (txn->done) txn->done(*txn, txn->rdata, txn->resp);
      }
    }
  }

  // WRITE RESPONSES
  if (t.o_s_bvalid && b_ready_) {
    uint8_t id = t.o_s_bid;
    auto &queue = writes_[id];
    if (queue.empty()) {
      sim_.check(false, strf("B with ID %02x and no write outstanding", id));
    } else {
      auto txn = queue.front();
      for (auto &pending : w_queue_)
        if (pending.first == txn) {
          sim_.check(false, strf("B for ID %02x before its last W beat", id));
          break;
        }
      if (sim_.options.verbose) sim_.note(strf("B  id %02x resp %d", id, t.o_s_bresp));
      queue.pop_front();
      writes_out_--;
      txn->resp.push_back(t.o_s_bresp);
      sim_.ref->on_b(id, t.o_s_bresp);
      if (txn->done) txn->done(*txn, {}, txn->resp);
    }
  }
}

// APB

void Apb::drive_idle() {
  Vtdy_rc &t = *sim_.top;
  t.i_apb_psel = 0;
  t.i_apb_penable = 0;
}

uint32_t Apb::access(bool write, uint16_t addr, uint32_t data, bool *slverr) {
  Vtdy_rc &t = *sim_.top;
  t.i_apb_psel = 1;
  t.i_apb_penable = 0;
  t.i_apb_pwrite = write;
  t.i_apb_paddr = addr;
  t.i_apb_pwdata = data;
  t.i_apb_pstrb = write ? 0xF : 0;
  t.i_apb_pprot = 0;
  sim_.step();
  t.i_apb_penable = 1;
  uint64_t start = sim_.cycle;
  uint32_t result = 0;
  for (;;) {
    t.i_apb_psel = 1;
    t.i_apb_penable = 1;
    t.eval();
    if (t.o_apb_pready) {
      result = t.o_apb_prdata;
      if (slverr) *slverr = t.o_apb_pslverr;
      sim_.step();
      break;
    }
    sim_.step();
    if (sim_.cycle - start > 64) fail(strf("APB %s of %04x: no PREADY within 64 cycles", write ? "write" : "read", addr));
  }
  drive_idle();
  return result;
}

uint32_t Apb::read(uint16_t addr, bool *slverr) { return access(false, addr, 0, slverr); }
void Apb::write(uint16_t addr, uint32_t data, bool *slverr) { access(true, addr, data, slverr); }

}  // namespace tdy
