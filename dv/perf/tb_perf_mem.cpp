// Card memory of the performance bench, in C++ through DPI

#include <cstdint>
#include <cstdio>
#include <cstring>
#include <deque>
#include <memory>
#include <string>
#include <unordered_map>

#include "svdpi.h"
#include "tb_perf_mem.h"
#include "verilated_save.h"

namespace {

constexpr int kWords = 8;  // 64-bit words per line
constexpr int kPageLog2 = 12;  // lines per page of the store
constexpr uint64_t kPageLines = uint64_t(1) << kPageLog2;

struct Line {
  uint64_t w[kWords];
};

// Sparse store: lines never written read as zero
class Store {
 public:
  Line* find(uint64_t line, bool create) {
    uint64_t page = line >> kPageLog2;
    if (page != last_page_ || !last_) {
      auto it = pages_.find(page);
      if (it == pages_.end()) {
        if (!create) return nullptr;
        auto fresh = std::make_unique<Line[]>(kPageLines);
        std::memset(fresh.get(), 0, sizeof(Line) * kPageLines);
        it = pages_.emplace(page, std::move(fresh)).first;
      }
      last_page_ = page;
      last_ = it->second.get();
    }
    return &last_[line & (kPageLines - 1)];
  }
  void read(uint64_t line, Line& out) {
    Line* l = find(line, false);
    if (l) out = *l;
    else std::memset(&out, 0, sizeof(out));
  }
  void write(uint64_t line, const Line& data, uint64_t strb) {
    Line* l = find(line, true);
    if (strb == ~uint64_t(0)) {
      *l = data;
      return;
    }
    uint8_t* d = reinterpret_cast<uint8_t*>(l->w);
    const uint8_t* s = reinterpret_cast<const uint8_t*>(data.w);
    for (int b = 0; b < 64; b++)
      if ((strb >> b) & 1) d[b] = s[b];
  }

 void save(VerilatedSerialize& out) const {
    uint64_t count = pages_.size();
    out.write(&count, sizeof(count));
    for (const auto& page : pages_) {
      out.write(&page.first, sizeof(page.first));
      out.write(page.second.get(), sizeof(Line) * kPageLines);
    }
  }
  void restore(VerilatedDeserialize& in) {
    pages_.clear();
    last_ = nullptr;
    uint64_t count = 0;
    in.read(&count, sizeof(count));
    for (uint64_t i = 0; i < count; i++) {
      uint64_t page = 0;
      auto lines = std::make_unique<Line[]>(kPageLines);
      in.read(&page, sizeof(page));
      in.read(lines.get(), sizeof(Line) * kPageLines);
      pages_.emplace(page, std::move(lines));
    }
  }

 private:
  std::unordered_map<uint64_t, std::unique_ptr<Line[]>> pages_;
  uint64_t last_page_ = 0;
  Line* last_ = nullptr;
};

struct Txn {
  bool is_write;
  uint8_t id;
  uint64_t line;
  int64_t due;
  uint64_t strb;
  Line data;
};

struct Rsp {
  uint8_t id;
  Line data;
};

struct Port {
  int64_t cycle = 0;
  int64_t stat_cycles = 0;
  int64_t stat_transfers = 0;
  int rd_inflight = 0;
  int wr_inflight = 0;
  int rd_inflight_max = 0;
  int wr_inflight_max = 0;
  bool ready = false;
  bool rvalid = false;
  bool bvalid = false;
  std::deque<Txn> pending;
  std::deque<Rsp> rsp_r;
  std::deque<uint8_t> rsp_b;
  std::deque<uint64_t> aw_wait;  // card lines
  std::deque<uint8_t> aw_id;
  std::deque<Txn> w_wait;
  void clear() {
    pending.clear();
    rsp_r.clear();
    rsp_b.clear();
    aw_wait.clear();
    aw_id.clear();
    w_wait.clear();
    rd_inflight = 0;
    wr_inflight = 0;
    ready = false;
    rvalid = false;
    bvalid = false;
  }
};

Store g_store;
Port g_port[2];
int64_t g_latency = 60;
std::string g_error;

template <typename T>
void save_queue(VerilatedSerialize& out, const std::deque<T>& queue) {
  uint64_t count = queue.size();
  out.write(&count, sizeof(count));
  for (const T& item : queue) out.write(&item, sizeof(T));
}

template <typename T>
void restore_queue(VerilatedDeserialize& in, std::deque<T>& queue) {
  uint64_t count = 0;
  in.read(&count, sizeof(count));
  queue.clear();
  for (uint64_t i = 0; i < count; i++) {
    T item;
    in.read(&item, sizeof(T));
    queue.push_back(item);
  }
}

// Save the scalar members of a port, then its queues
template <typename Stream>
void port_scalars(Stream& stream, Port& p) {
  stream.bytes(&p.cycle, sizeof(p.cycle));
  stream.bytes(&p.stat_cycles, sizeof(p.stat_cycles));
  stream.bytes(&p.stat_transfers, sizeof(p.stat_transfers));
  stream.bytes(&p.rd_inflight, sizeof(p.rd_inflight));
  stream.bytes(&p.wr_inflight, sizeof(p.wr_inflight));
  stream.bytes(&p.rd_inflight_max, sizeof(p.rd_inflight_max));
  stream.bytes(&p.wr_inflight_max, sizeof(p.wr_inflight_max));
  stream.bytes(&p.ready, sizeof(p.ready));
  stream.bytes(&p.rvalid, sizeof(p.rvalid));
  stream.bytes(&p.bvalid, sizeof(p.bvalid));
}

struct Writer {
  VerilatedSerialize& out;
  void bytes(const void* data, size_t size) { out.write(data, size); }
};

struct Reader {
  VerilatedDeserialize& in;
  void bytes(void* data, size_t size) { in.read(data, size); }
};

void to_line(const svBitVecVal* v, Line& l) {
  for (int i = 0; i < kWords; i++) l.w[i] = uint64_t(v[2 * i]) | (uint64_t(v[2 * i + 1]) << 32);
}

void from_line(const Line& l, svBitVecVal* v) {
  for (int i = 0; i < kWords; i++) {
    v[2 * i] = svBitVecVal(l.w[i]);
    v[2 * i + 1] = svBitVecVal(l.w[i] >> 32);
  }
}

// Card line of a port address, interleaved on bit 0 of the line
uint64_t card_line(int port, uint64_t addr) {
  uint64_t port_line = (addr >> 6) & ((uint64_t(1) << 42) - 1);
  return (port_line << 1) | uint64_t(port);
}

void add_error(const std::string& text) {
  if (!g_error.empty()) g_error += "; ";
  g_error += text;
}

bool check_shape(int port, const char* channel, uint64_t addr, int len, int size, int burst) {
  bool ok = true;
  char buf[200];
  if (len != 0 || size != 6 || burst != 1 || (addr & 63) != 0) {
    std::snprintf(buf, sizeof(buf), "memory port %d: %s shape len %d size %d burst %d addr %012llx",
                  port, channel, len, size, burst, (unsigned long long)addr);
    add_error(buf);
    ok = false;
  }
  if ((addr >> 47) & 1) {
    std::snprintf(buf, sizeof(buf), "memory port %d: %s address %012llx beyond the port range",
                  port, channel, (unsigned long long)addr);
    add_error(buf);
    ok = false;
  }
  return ok;
}

}  // namespace

extern "C" {

void tb_perf_mem_reset(int port) { g_port[port].clear(); }

void tb_perf_mem_set_latency(int cycles) { g_latency = cycles; }

// One clock edge of a port out of reset. The inputs are the values before the
// edge; the outputs are the registered values after it. Returns the number of
// check failures, whose text tb_perf_mem_error gives.
int tb_perf_mem_edge(int port, unsigned char arvalid, unsigned char arid, long long araddr,
                     unsigned char arlen, unsigned char arsize, unsigned char arburst,
                     unsigned char awvalid, unsigned char awid, long long awaddr,
                     unsigned char awlen, unsigned char awsize, unsigned char awburst,
                     unsigned char wvalid, const svBitVecVal* wdata, long long wstrb,
                     unsigned char wlast, unsigned char rready, unsigned char bready,
                     unsigned char* rvalid, unsigned char* rid, svBitVecVal* rdata,
                     unsigned char* bvalid, unsigned char* bid) {
  Port& p = g_port[port];
  int errors = 0;
  p.cycle++;
  p.stat_cycles++;

  // Retire responses taken this edge
  if (p.rvalid && rready) {
    p.rsp_r.pop_front();
    p.rd_inflight--;
  }
  if (p.bvalid && bready) {
    p.rsp_b.pop_front();
    p.wr_inflight--;
  }

  // Accept read addresses, then write addresses and data, paired in order.
  // The ready outputs are high from the first edge out of reset on.
  if (!p.ready) arvalid = awvalid = wvalid = 0;
  p.ready = true;
  if (arvalid) {
    if (!check_shape(port, "AR", uint64_t(araddr), arlen, arsize, arburst)) errors++;
    Txn t;
    t.is_write = false;
    t.id = arid;
    t.line = card_line(port, uint64_t(araddr));
    t.due = p.cycle + g_latency;
    t.strb = 0;
    p.pending.push_back(t);
    if (++p.rd_inflight > p.rd_inflight_max) p.rd_inflight_max = p.rd_inflight;
  }
  if (awvalid) {
    if (!check_shape(port, "AW", uint64_t(awaddr), awlen, awsize, awburst)) errors++;
    p.aw_wait.push_back(card_line(port, uint64_t(awaddr)));
    p.aw_id.push_back(awid);
    if (++p.wr_inflight > p.wr_inflight_max) p.wr_inflight_max = p.wr_inflight;
  }
  if (wvalid) {
    if (!wlast) {
      char buf[80];
      std::snprintf(buf, sizeof(buf), "memory port %d: W beat without WLAST", port);
      add_error(buf);
      errors++;
    }
    Txn t;
    to_line(wdata, t.data);
    t.strb = uint64_t(wstrb);
    p.w_wait.push_back(t);
  }
  while (!p.aw_wait.empty() && !p.w_wait.empty()) {
    Txn t = p.w_wait.front();
    p.w_wait.pop_front();
    t.is_write = true;
    t.id = p.aw_id.front();
    t.line = p.aw_wait.front();
    t.due = p.cycle + g_latency;
    p.aw_wait.pop_front();
    p.aw_id.pop_front();
    p.pending.push_back(t);
  }

  // Serve one line per cycle, reads and writes together
  if (!p.pending.empty() && p.pending.front().due <= p.cycle) {
    const Txn& t = p.pending.front();
    if (t.is_write) {
      g_store.write(t.line, t.data, t.strb);
      p.rsp_b.push_back(t.id);
    } else {
      Rsp r;
      r.id = t.id;
      g_store.read(t.line, r.data);
      p.rsp_r.push_back(r);
    }
    p.pending.pop_front();
    p.stat_transfers++;
  }

  // Present responses; the data of an empty channel keeps its last value
  p.rvalid = !p.rsp_r.empty();
  *rvalid = p.rvalid;
  if (p.rvalid) {
    *rid = p.rsp_r.front().id;
    from_line(p.rsp_r.front().data, rdata);
  }
  p.bvalid = !p.rsp_b.empty();
  *bvalid = p.bvalid;
  if (p.bvalid) *bid = p.rsp_b.front();
  return errors;
}

const char* tb_perf_mem_error() {
  static std::string text;
  text = g_error;
  g_error.clear();
  return text.c_str();
}

void tb_perf_mem_write(long long line, const svBitVecVal* data) {
  Line l;
  to_line(data, l);
  g_store.write(uint64_t(line), l, ~uint64_t(0));
}

void tb_perf_mem_read(long long line, svBitVecVal* data) {
  Line l;
  g_store.read(uint64_t(line), l);
  from_line(l, data);
}

void tb_perf_mem_reset_stats() {
  for (Port& p : g_port) {
    p.stat_cycles = 0;
    p.stat_transfers = 0;
    p.rd_inflight_max = p.rd_inflight;
    p.wr_inflight_max = p.wr_inflight;
  }
}

void tb_perf_mem_get_stats(int port, long long* transfers, long long* cycles, int* rd_max,
                           int* wr_max) {
  const Port& p = g_port[port];
  *transfers = p.stat_transfers;
  *cycles = p.stat_cycles;
  *rd_max = p.rd_inflight_max;
  *wr_max = p.wr_inflight_max;
}
}

void tb_perf_mem_save(VerilatedSerialize& out) {
  Writer writer{out};
  g_store.save(out);
  out.write(&g_latency, sizeof(g_latency));
  for (Port& p : g_port) {
    port_scalars(writer, p);
    save_queue(out, p.pending);
    save_queue(out, p.rsp_r);
    save_queue(out, p.rsp_b);
    save_queue(out, p.aw_wait);
    save_queue(out, p.aw_id);
    save_queue(out, p.w_wait);
  }
}

void tb_perf_mem_restore(VerilatedDeserialize& in) {
  Reader reader{in};
  g_store.restore(in);
  in.read(&g_latency, sizeof(g_latency));
  for (Port& p : g_port) {
    port_scalars(reader, p);
    restore_queue(in, p.pending);
    restore_queue(in, p.rsp_r);
    restore_queue(in, p.rsp_b);
    restore_queue(in, p.aw_wait);
    restore_queue(in, p.aw_id);
    restore_queue(in, p.w_wait);
  }
}
