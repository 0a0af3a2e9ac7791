// Performance bench sequencer

#include <cinttypes>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <random>
#include <string>
#include <sys/stat.h>
#include <vector>

#include "Vtb_perf.h"
#include "Vtb_perf__Dpi.h"
#include "tb_perf_mem.h"
#include "verilated.h"
#include "verilated_save.h"

namespace {

constexpr int kQueues = 16;
constexpr int kSlots = 4;
constexpr int kSqLog2 = 12;
constexpr int kCqLog2 = 12;
constexpr int kSqEntries = 1 << kSqLog2;
constexpr uint64_t kMoveLogBase = 0x0000'0008'0000ULL;
constexpr uint64_t kStashBase = 0x0000'0010'0000ULL;
constexpr uint64_t kSqBase = 0x0000'0100'0000ULL;
constexpr uint64_t kCqBase = 0x0000'0200'0000ULL;
constexpr int kLatency = 120;
constexpr int kKickLimit = 8;
constexpr int kBudget = 256;
constexpr int kPeriod = 64;
constexpr int kRingBatch = 256;
constexpr int kReleaseBatch = 1024;
constexpr int kMaxWalk = 1000;
constexpr int64_t kIdleLimit = 100000;
constexpr unsigned kRegTimeout = 4000;
constexpr double kClockMhz = 400.0;
constexpr int kLookupTable = 0;
constexpr int kInsertTable = 1;
constexpr uint32_t kSaveMagic = 0x53434850;

struct Line {
  uint64_t w[8];
};

// Opcodes and completion status codes of the specification
constexpr int kOpLookup = 0x01;
constexpr int kOpInsert = 0x02;
constexpr int kStFound = 0x00;
constexpr int kStNotFound = 0x01;
constexpr int kStInserted = 0x02;
constexpr int kStInsertedStash = 0x03;
constexpr int kStTableFull = 0x07;

const char* status_name(int code) {
  switch (code) {
    case 0x00: return "FOUND";
    case 0x01: return "NOT_FOUND";
    case 0x02: return "INSERTED";
    case 0x03: return "INSERTED_STASH";
    case 0x04: return "EXISTS";
    case 0x05: return "UPDATED";
    case 0x06: return "DELETED";
    case 0x07: return "TABLE_FULL";
    case 0x08: return "CONFLICT";
    case 0x10: return "INVALID_COMMAND";
    case 0x11: return "TABLE_DISABLED";
    case 0x12: return "INVALID_KEY";
    case 0x20: return "MEM_ERROR";
    case 0x21: return "POISONED";
    default: return "an unknown status";
  }
}

// Register map, read from the register header at start
struct Codes {
  int move_log_lines, move_log_base_lo, move_log_base_hi;
  int tdesc_base, tdesc_stride, tdesc_base_lo, tdesc_base_hi, tdesc_stash_lo, tdesc_stash_hi;
  int tdesc_cfg, tdesc_seed1, tdesc_seed2;
  int tcfg_kick_lsb, tcfg_retry_lsb, tcfg_budget_lsb;
  int tctl_base, tctl_stride, tctl_ctrl, tctl_status, tstatus_ready;
  int queue_base, queue_stride, q_sq_base_lo, q_sq_base_hi, q_cq_base_lo, q_cq_base_hi;
  int q_size, q_ctrl, q_coal, q_sq_tail, q_cq_head;
  int stat_base, stat_stride, stat_inserts, stat_stash_inserts, stat_retries, stat_kicks0;
};

int code_of(const char* name) {
  int value = tb_perf_const(name);
  if (value < 0) {
    std::fprintf(stderr, "perf bench: no constant %s in the design headers\n", name);
    std::exit(2);
  }
  return value;
}

uint64_t mix64(uint64_t x) {
  uint64_t z = x + 0x9E3779B97F4A7C15ULL;
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ULL;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBULL;
  return z ^ (z >> 31);
}

// Give every index its own nonzero key, because mix64 is a bijection
uint64_t key_of(int stream, int64_t index) {
  uint64_t key = mix64((uint64_t(uint8_t(stream)) << 56) | (uint64_t(index) & ((1ULL << 56) - 1)));
  return key == 0 ? 1ULL << 63 : key;
}

uint64_t value_of(uint64_t key) { return ~key ^ 0x0123456789ABCDEFULL; }

uint64_t table_base(int number) { return uint64_t(number + 1) << 36; }
uint64_t stash_base(int number) { return kStashBase + 0x1000ULL * uint64_t(number); }
uint64_t sq_base(int queue) { return kSqBase + (uint64_t(queue) << (kSqLog2 + 7)); }
uint64_t cq_base(int queue) { return kCqBase + (uint64_t(queue) << (kCqLog2 + 4)); }
uint32_t seed1_of(int number) { return 0x12345678u + uint32_t(number); }
uint32_t seed2_of(int number) { return 0x9ABCDEF0u - uint32_t(number); }

void mem_write(uint64_t line, const Line& data) {
  svBitVecVal words[16];
  for (int i = 0; i < 8; i++) {
    words[2 * i] = svBitVecVal(data.w[i]);
    words[2 * i + 1] = svBitVecVal(data.w[i] >> 32);
  }
  tb_perf_mem_write((long long)line, words);
}

Line mem_read(uint64_t line) {
  svBitVecVal words[16];
  tb_perf_mem_read((long long)line, words);
  Line data;
  for (int i = 0; i < 8; i++) data.w[i] = uint64_t(words[2 * i]) | (uint64_t(words[2 * i + 1]) << 32);
  return data;
}

// Bench state that a saved run carries, all plain values
struct State {
  // Clock and checks
  int64_t cycle;
  bool mid_cycle;
  int tests_passed;
  int tests_failed;
  int errors;
  int errors_at_start;
  int mismatches_shown;

  // Register slave inputs, applied after each rising edge
  bool awvalid, wvalid, arvalid;
  uint16_t awaddr, araddr;
  uint32_t wdata;

  // Queue driver
  int sq_tail[kQueues];
  int cq_head[kQueues];
  bool cq_phase[kQueues];
  int cq_released[kQueues];
  int sq_rung[kQueues];
  int64_t submitted[kQueues];
  int64_t completed[kQueues];
  int32_t slot_key[kQueues][kSqEntries];
  uint32_t slot_id[kQueues][kSqEntries];
  bool slot_busy[kQueues][kSqEntries];
  bool slot_absent[kQueues][kSqEntries];
  uint8_t slot_op[kQueues][kSqEntries];
  uint32_t next_id;

  // Completion counts of the current run
  int64_t total_done;
  int64_t status_count[256];
  int64_t kick_count[16];
  int64_t cycles_at[101];
  int key_stream;
  int64_t next_key;
  int64_t next_miss;

  // Pump of the fill, at the point it was saved
  int64_t pump_issued;
  int64_t pump_last_done;
  int64_t pump_last_progress;
  int64_t pump_done_before;
  int64_t pump_start;
  int pump_next_report;

  // Run settings, checked on a restore
  int log2_buckets;
  int retry_limit;
  int fill_pct;
  int stretch_pct;
};

class Bench {
 public:
  Bench(VerilatedContext* context, Vtb_perf* top) : context_(context), top_(top) {
    state_ = std::make_unique<State>();
    std::memset(state_.get(), 0, sizeof(State));
    s().mid_cycle = true;
    s().next_id = 1;
  }

  int run(int argc, char** argv);

 private:
  State& s() { return *state_; }

  // Clock
  void apply_inputs();
  void edge();
  void wait_posedge(int count = 1);
  void wait_negedge();

  // Checks
  void error(const char* format, ...);
  int error_count() { return s().errors + tb_perf_errors(); }
  void start_test(const char* name);
  void end_test(const char* name, bool target_met);

  // Register access
  void reg_write(uint16_t addr, uint32_t data, int& resp);
  void reg_write_expect(uint16_t addr, uint32_t data);
  void reg_read(uint16_t addr, uint32_t& data, int& resp);
  uint16_t qreg(int queue, int offset) {
    return uint16_t(codes_.queue_base + codes_.queue_stride * queue + offset);
  }
  uint16_t tdesc(int number, int offset) {
    return uint16_t(codes_.tdesc_base + codes_.tdesc_stride * number + offset);
  }
  uint16_t tctl(int number, int offset) {
    return uint16_t(codes_.tctl_base + codes_.tctl_stride * number + offset);
  }

  // Flow
  void apply_reset();
  void setup_block();
  void enable_table(int number, bool clear_stash = true);
  void place_stash(int64_t first_index);
  void enable_queues();
  void place_command(int queue, int op, int table_number, int key_index, bool absent = false);
  void show_buckets(uint64_t key, uint64_t result);
  void check_entry(int queue, const uint64_t entry[2]);
  int drain_cq(int queue);
  bool pump(int64_t count, int op, int table_number, const char* label, int report_pct,
            bool resume);
  void place_image(int64_t keys);
  void clear_counts();
  void run_lookups(int fill_pct, int64_t lookups);
  void read_stat(int offset, uint32_t& value);
  void run_fill(int fill_pct, int stretch_pct, bool resume);

  // Saved runs
  void save(int pct);
  bool restore(const std::string& path);

  VerilatedContext* context_;
  Vtb_perf* top_;
  std::unique_ptr<State> state_;
  Codes codes_;
  std::mt19937_64 random_;
  std::vector<bool> key_placed_;
  std::vector<int> placed_index_;
  std::string save_dir_;
  bool saving_ = false;
  int miss_pct_ = 0;
  int stash_keys_ = 0;
};

void Bench::apply_inputs() {
  top_->s_axil_awvalid = s().awvalid;
  top_->s_axil_awaddr = s().awaddr;
  top_->s_axil_wvalid = s().wvalid;
  top_->s_axil_wdata = s().wdata;
  top_->s_axil_wstrb = 0xF;
  top_->s_axil_arvalid = s().arvalid;
  top_->s_axil_araddr = s().araddr;
}

// One rising edge and the falling edge after it. The sequencer works on the
// values before each rising edge and its register inputs change after it, as
// a testbench process that waits on the edge and drives nonblocking.
void Bench::edge() {
  top_->clk = 1;
  context_->timeInc(1);
  top_->eval();
  apply_inputs();
  s().cycle++;
  top_->clk = 0;
  context_->timeInc(1);
  top_->eval();
}

void Bench::wait_posedge(int count) {
  for (int i = 0; i < count; i++) {
    if (s().mid_cycle) s().mid_cycle = false;
    else edge();
  }
}

void Bench::wait_negedge() {
  if (!s().mid_cycle) edge();
  s().mid_cycle = true;
}

void Bench::error(const char* format, ...) {
  char text[512];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof(text), format, args);
  va_end(args);
  s().errors++;
  std::printf("ERROR cycle %" PRId64 ": %s\n", s().cycle, text);
}

void Bench::start_test(const char* name) {
  std::printf("test %s: start at cycle %" PRId64 "\n", name, s().cycle);
  s().errors_at_start = error_count();
}

void Bench::end_test(const char* name, bool target_met) {
  int errors = error_count() - s().errors_at_start;
  if (errors == 0 && target_met) {
    s().tests_passed++;
    std::printf("test %s: pass\n", name);
  } else {
    s().tests_failed++;
    std::printf("test %s: FAIL (%d errors, target %s)\n", name, errors,
                target_met ? "met" : "missed");
  }
}

// Write one register with AW and W together, then wait for B
void Bench::reg_write(uint16_t addr, uint32_t data, int& resp) {
  bool aw_done = false;
  bool w_done = false;
  unsigned waited = 0;
  s().awaddr = addr;
  s().wdata = data;
  s().awvalid = true;
  s().wvalid = true;
  while (!(aw_done && w_done)) {
    wait_posedge();
    if (!top_->rst_n) continue;
    if (top_->s_axil_awready && !aw_done) {
      aw_done = true;
      s().awvalid = false;
    }
    if (top_->s_axil_wready && !w_done) {
      w_done = true;
      s().wvalid = false;
    }
    if (++waited > kRegTimeout) {
      error("register write 0x%04x not accepted", addr);
      s().awvalid = s().wvalid = s().arvalid = false;
      resp = 3;
      return;
    }
  }
  waited = 0;
  do {
    wait_posedge();
    if (++waited > kRegTimeout) {
      error("register write 0x%04x not answered", addr);
      resp = 3;
      return;
    }
  } while (!top_->s_axil_bvalid);
  resp = top_->s_axil_bresp;
}

void Bench::reg_write_expect(uint16_t addr, uint32_t data) {
  int resp;
  reg_write(addr, data, resp);
  if (resp != 0)
    error("register write 0x%04x = 0x%08x: response %d, expected 0", addr, data, resp);
}

void Bench::reg_read(uint16_t addr, uint32_t& data, int& resp) {
  unsigned waited = 0;
  s().araddr = addr;
  s().arvalid = true;
  do {
    wait_posedge();
    if (++waited > kRegTimeout) {
      error("register read 0x%04x not accepted", addr);
      s().awvalid = s().wvalid = s().arvalid = false;
      data = 0;
      resp = 3;
      return;
    }
  } while (!(top_->s_axil_arready && top_->rst_n));
  s().arvalid = false;
  waited = 0;
  do {
    wait_posedge();
    if (++waited > kRegTimeout) {
      error("register read 0x%04x not answered", addr);
      data = 0;
      resp = 3;
      return;
    }
  } while (!top_->s_axil_rvalid);
  data = top_->s_axil_rdata;
  resp = top_->s_axil_rresp;
}

// Reset with a falling edge, so every flop sees its asynchronous reset. The
// pulse high comes before the first clock edge, where the memory model does
// not take it for the end of reset.
void Bench::apply_reset() {
  top_->clk = 0;
  top_->rst_n = 0;
  apply_inputs();
  top_->eval();
  top_->rst_n = 1;
  top_->eval();
  top_->rst_n = 0;
  top_->eval();
  wait_posedge(20);
  wait_negedge();
  top_->rst_n = 1;
  top_->eval();
  wait_posedge(4);
}

void Bench::setup_block() {
  Line zero{};
  for (int i = 0; i < codes_.move_log_lines; i++) mem_write((kMoveLogBase >> 6) + i, zero);
  reg_write_expect(uint16_t(codes_.move_log_base_lo), uint32_t(kMoveLogBase));
  reg_write_expect(uint16_t(codes_.move_log_base_hi), uint32_t(kMoveLogBase >> 32));
}

// Program a table's descriptor and wait for READY
void Bench::enable_table(int number, bool clear_stash) {
  uint64_t base = table_base(number);
  uint64_t stash = stash_base(number);
  Line zero{};
  if (clear_stash)
    for (int i = 0; i < 8; i++) mem_write((stash >> 6) + i, zero);
  uint32_t cfg = uint32_t(s().log2_buckets) | (uint32_t(kKickLimit) << codes_.tcfg_kick_lsb) |
                 (uint32_t(s().retry_limit) << codes_.tcfg_retry_lsb) |
                 (uint32_t(kBudget) << codes_.tcfg_budget_lsb);
  reg_write_expect(tdesc(number, codes_.tdesc_base_lo), uint32_t(base));
  reg_write_expect(tdesc(number, codes_.tdesc_base_hi), uint32_t(base >> 32));
  reg_write_expect(tdesc(number, codes_.tdesc_stash_lo), uint32_t(stash));
  reg_write_expect(tdesc(number, codes_.tdesc_stash_hi), uint32_t(stash >> 32));
  reg_write_expect(tdesc(number, codes_.tdesc_cfg), cfg);
  reg_write_expect(tdesc(number, codes_.tdesc_seed1), seed1_of(number));
  reg_write_expect(tdesc(number, codes_.tdesc_seed2), seed2_of(number));
  reg_write_expect(tctl(number, codes_.tctl_ctrl), 1);
  int waited = 0;
  uint32_t status = 0;
  int resp;
  do {
    wait_posedge(16);
    reg_read(tctl(number, codes_.tctl_status), status, resp);
    waited += 16;
  } while (!((status >> codes_.tstatus_ready) & 1) && waited < 100000);
  if (!((status >> codes_.tstatus_ready) & 1)) error("table %d never became ready", number);
}

// Program and enable every queue, polled with no coalescing
void Bench::enable_queues() {
  Line zero{};
  for (int q = 0; q < kQueues; q++) {
    uint64_t sq = sq_base(q);
    uint64_t cq = cq_base(q);
    for (int i = 0; i < (1 << kCqLog2) / 4; i++) mem_write((cq >> 6) + i, zero);
    reg_write_expect(qreg(q, codes_.q_sq_base_lo), uint32_t(sq));
    reg_write_expect(qreg(q, codes_.q_sq_base_hi), uint32_t(sq >> 32));
    reg_write_expect(qreg(q, codes_.q_cq_base_lo), uint32_t(cq));
    reg_write_expect(qreg(q, codes_.q_cq_base_hi), uint32_t(cq >> 32));
    reg_write_expect(qreg(q, codes_.q_size), uint32_t(kSqLog2) | (uint32_t(kCqLog2) << 8));
    reg_write_expect(qreg(q, codes_.q_coal), 0);
    reg_write_expect(qreg(q, codes_.q_ctrl), 1);
    s().sq_tail[q] = 0;
    s().sq_rung[q] = 0;
    for (int i = 0; i < kSqEntries; i++) s().slot_busy[q][i] = false;
    s().cq_head[q] = 0;
    s().cq_released[q] = 0;
    s().cq_phase[q] = true;
    s().submitted[q] = 0;
    s().completed[q] = 0;
  }
}

// Write one command into a queue's SQ through the backdoor
void Bench::place_command(int queue, int op, int table_number, int key_index, bool absent) {
  uint64_t key = key_of(s().key_stream, key_index);
  Line first{};
  Line second{};
  first.w[0] = uint64_t(op & 0xFF) | (uint64_t(table_number & 0xFF) << 16) | (8ULL << 24) |
               (uint64_t(s().next_id) << 32);
  first.w[1] = value_of(key);
  second.w[0] = key;
  uint64_t line = (sq_base(queue) >> 6) + 2 * uint64_t(s().sq_tail[queue]);
  mem_write(line, first);
  mem_write(line + 1, second);
  int tail = s().sq_tail[queue];
  s().slot_key[queue][tail] = key_index;
  s().slot_id[queue][tail] = s().next_id;
  s().slot_busy[queue][tail] = true;
  s().slot_op[queue][tail] = uint8_t(op);
  s().slot_absent[queue][tail] = absent;
  s().next_id++;
  s().sq_tail[queue] = (tail + 1) % kSqEntries;
  s().submitted[queue]++;
}

// Print both buckets of a key whose lookup went wrong, and where the
// returned value is stored
void Bench::show_buckets(uint64_t key, uint64_t result) {
  int buckets[2];
  tb_perf_buckets(key, s().log2_buckets, int(seed1_of(kLookupTable)), int(seed2_of(kLookupTable)),
                  &buckets[0], &buckets[1]);
  for (int bucket : buckets) {
    Line line = mem_read((table_base(kLookupTable) >> 6) + uint64_t(bucket));
    for (int slot = 0; slot < kSlots; slot++) {
      uint64_t stored_key = line.w[2 * slot];
      uint64_t stored_value = line.w[2 * slot + 1];
      std::printf("    bucket %05x slot %d: key %016" PRIx64 " value %016" PRIx64 "%s%s\n", bucket,
                  slot, stored_key, stored_value, stored_key == key ? ", the key" : "",
                  stored_value == result ? ", the returned value" : "");
    }
  }
}

// Check a completion against the command in its SQ slot
void Bench::check_entry(int queue, const uint64_t entry[2]) {
  int status = int((entry[0] >> 32) & 0xFF);
  int kicks = int((entry[0] >> 44) & 0xF);
  int slot = int((entry[0] >> 48) & 0xFFFF);
  uint32_t id = uint32_t(entry[0]);
  s().status_count[status]++;
  if (slot >= kSqEntries || !s().slot_busy[queue][slot]) {
    error("queue %d slot %d: completion id %u for a slot with no command", queue, slot, id);
    return;
  }
  uint64_t key = key_of(s().key_stream, s().slot_key[queue][slot]);
  s().slot_busy[queue][slot] = false;
  if (id != s().slot_id[queue][slot])
    error("queue %d slot %d: completion has command id %u, the slot holds id %u", queue, slot, id,
          s().slot_id[queue][slot]);
  int op = s().slot_op[queue][slot];
  if (op == kOpLookup && s().slot_absent[queue][slot]) {
    if (status != kStNotFound)
      error("queue %d slot %d: lookup of absent key %016" PRIx64 " gave %s, expected NOT_FOUND",
            queue, slot, key, status_name(status));
  } else if (op == kOpLookup) {
    if (status != kStFound || entry[1] != value_of(key)) {
      error("queue %d slot %d: lookup of %016" PRIx64 " gave %s %016" PRIx64
            ", expected FOUND %016" PRIx64,
            queue, slot, key, status_name(status), entry[1], value_of(key));
      if (s().mismatches_shown < 4) show_buckets(key, entry[1]);
      s().mismatches_shown++;
    }
  } else if (op == kOpInsert) {
    if (status == kStInserted) {
      s().kick_count[kicks]++;
      if (kicks > kKickLimit) error("queue %d slot %d: %d kicks", queue, slot, kicks);
    } else if (status != kStInsertedStash && status != kStTableFull) {
      error("queue %d slot %d: insert of new key %016" PRIx64 " gave %s", queue, slot, key,
            status_name(status));
    }
  } else {
    error("queue %d slot %d: completion for no command", queue, slot);
  }
}

// Take every new CQ entry of a queue
int Bench::drain_cq(int queue) {
  int taken = 0;
  for (;;) {
    uint64_t addr = cq_base(queue) + 16 * uint64_t(s().cq_head[queue]);
    Line data = mem_read(addr >> 6);
    int part = int((addr >> 4) & 3);
    uint64_t entry[2] = {data.w[2 * part], data.w[2 * part + 1]};
    if (bool((entry[0] >> 40) & 1) != s().cq_phase[queue]) break;
    check_entry(queue, entry);
    taken++;
    s().completed[queue]++;
    if (++s().cq_head[queue] == (1 << kCqLog2)) {
      s().cq_head[queue] = 0;
      s().cq_phase[queue] = !s().cq_phase[queue];
    }
  }
  return taken;
}

// Keep every queue fed until count commands of one opcode have completed.
// Commands are written in bulk and doorbells rung in batches, and the bench
// looks at the queues only every kPeriod cycles. A resumed pump takes its
// position from the saved state.
bool Bench::pump(int64_t count, int op, int table_number, const char* label, int report_pct,
                 bool resume) {
  State& st = s();
  if (!resume) {
    st.pump_issued = 0;
    st.pump_done_before = st.total_done;
    st.pump_last_done = st.total_done;
    st.pump_last_progress = st.cycle;
    st.pump_next_report = report_pct;
    st.pump_start = st.cycle;
    st.cycles_at[0] = st.cycle;
  }
  while (st.total_done - st.pump_done_before < count) {
    // Top up the SQs in turns, so the queues stay even
    int64_t share = (count - st.pump_issued) / kQueues + 1;
    for (int q = 0; q < kQueues; q++) {
      int64_t room = (1 << kSqLog2) - 1 - (st.submitted[q] - st.completed[q]);
      if (room > share) room = share;
      int64_t added = 0;
      // Reuse a slot only once its command has completed, because
      // completions come out of SQ order
      while (added < room && st.pump_issued < count && !st.slot_busy[q][st.sq_tail[q]]) {
        int key_index;
        bool absent = false;
        if (op == kOpLookup && miss_pct_ > 0 &&
            std::uniform_int_distribution<int>(0, 99)(random_) < miss_pct_) {
          key_index = int(st.next_miss++);
          absent = true;
        } else if (op == kOpLookup) {
          key_index = placed_index_[std::uniform_int_distribution<size_t>(
              0, placed_index_.size() - 1)(random_)];
        } else {
          key_index = int(st.next_key++);
        }
        place_command(q, op, table_number, key_index, absent);
        added++;
        st.pump_issued++;
      }
      if (st.submitted[q] - st.sq_rung[q] >= kRingBatch ||
          (st.pump_issued == count && st.submitted[q] != st.sq_rung[q])) {
        reg_write_expect(qreg(q, codes_.q_sq_tail), uint32_t(st.sq_tail[q]));
        st.sq_rung[q] = int(st.submitted[q]);
      }
    }

    wait_posedge(kPeriod);

    // Take completions and release CQ entries in batches
    for (int q = 0; q < kQueues; q++) {
      int taken = drain_cq(q);
      st.total_done += taken;
      if (int(st.completed[q]) - st.cq_released[q] >= kReleaseBatch ||
          (taken != 0 && st.total_done - st.pump_done_before >= count)) {
        reg_write_expect(qreg(q, codes_.q_cq_head), uint32_t(st.cq_head[q]));
        st.cq_released[q] = int(st.completed[q]);
      }
    }

    // Report progress, and save the fill at each tenth
    while (st.pump_next_report <= 100 &&
           (st.total_done - st.pump_done_before) * 100 >= int64_t(st.pump_next_report) * count) {
      int64_t done = st.total_done - st.pump_done_before;
      st.cycles_at[st.pump_next_report] = st.cycle;
      std::printf("  %s: %d%% (%" PRId64 " of %" PRId64 ") at cycle %" PRId64
                  ", %.3f per cycle since the start\n",
                  label, st.pump_next_report, done, count, st.cycle - st.pump_start,
                  double(done) / double(st.cycle - st.pump_start));
      int reached = st.pump_next_report;
      st.pump_next_report += report_pct;
      if (saving_ && reached % 10 == 0) save(reached);
    }

    // Stop a run that makes no progress
    if (st.total_done != st.pump_last_done) {
      st.pump_last_done = st.total_done;
      st.pump_last_progress = st.cycle;
    } else if (st.cycle - st.pump_last_progress > kIdleLimit) {
      error("%s: no completion for %" PRId64 " cycles, %" PRId64 " of %" PRId64 " done, stopped",
            label, kIdleLimit, st.total_done - st.pump_done_before, count);
      return false;
    }
  }
  return true;
}

// Place keys of the lookup stream in the table through the backdoor,
// moving earlier keys along a random walk where both buckets are full
void Bench::place_image(int64_t keys) {
  int64_t buckets = int64_t(1) << s().log2_buckets;
  std::vector<int> slots(size_t(kSlots * buckets), 0);
  key_placed_.assign(size_t(keys), false);
  int dropped = 0;
  auto pick = [this](int range) {
    return int(std::uniform_int_distribution<int>(0, range)(random_));
  };
  auto buckets_of = [this](int index, int& primary, int& alternate) {
    tb_perf_buckets(key_of(s().key_stream, index), s().log2_buckets, int(seed1_of(kLookupTable)),
                    int(seed2_of(kLookupTable)), &primary, &alternate);
  };
  auto take_free = [&slots](int bucket, int moving) {
    for (int slot = 0; slot < kSlots; slot++) {
      if (slots[kSlots * bucket + slot] == 0) {
        slots[kSlots * bucket + slot] = moving + 1;
        return true;
      }
    }
    return false;
  };
  for (int64_t i = 0; i < keys; i++) {
    int moving = int(i);
    int primary;
    int alternate;
    key_placed_[i] = true;
    buckets_of(moving, primary, alternate);
    int bucket = pick(1) == 0 ? primary : alternate;
    bool done = take_free(primary, moving) || take_free(alternate, moving);
    int steps = 0;
    while (!done && steps < kMaxWalk) {
      int victim_slot = kSlots * bucket + pick(kSlots - 1);
      int victim = slots[victim_slot] - 1;
      slots[victim_slot] = moving + 1;
      moving = victim;
      buckets_of(moving, primary, alternate);
      bucket = bucket == primary ? alternate : primary;
      done = take_free(bucket, moving);
      steps++;
    }
    if (!done) {
      key_placed_[moving] = false;
      dropped++;
    }
  }

  // Write the bucket lines
  for (int64_t b = 0; b < buckets; b++) {
    Line line{};
    for (int slot = 0; slot < kSlots; slot++) {
      int index = slots[kSlots * b + slot];
      if (index != 0) {
        uint64_t key = key_of(s().key_stream, index - 1);
        line.w[2 * slot] = key;
        line.w[2 * slot + 1] = value_of(key);
      }
    }
    mem_write((table_base(kLookupTable) >> 6) + uint64_t(b), line);
  }
  placed_index_.clear();
  for (int64_t i = 0; i < keys; i++)
    if (key_placed_[i]) placed_index_.push_back(int(i));
  std::printf("  image: %zu keys in %" PRId64 " buckets (%.1f%% load), %d left out\n",
              placed_index_.size(), buckets,
              100.0 * double(placed_index_.size()) / double(kSlots * buckets), dropped);
  if (dropped != 0) error("%d keys could not be placed in the image", dropped);
}

// Fill the first stash entries of the lookup table with keys that follow the
// image, entry e in line e / 4 and slot e % 4. The table enable builds the
// stash directory from these lines.
void Bench::place_stash(int64_t first_index) {
  uint64_t stash = stash_base(kLookupTable) >> 6;
  for (int line_index = 0; line_index < 8; line_index++) {
    Line line{};
    for (int slot = 0; slot < kSlots; slot++) {
      int entry = kSlots * line_index + slot;
      if (entry >= stash_keys_) break;
      int index = int(first_index) + entry;
      uint64_t key = key_of(s().key_stream, index);
      line.w[2 * slot] = key;
      line.w[2 * slot + 1] = value_of(key);
      placed_index_.push_back(index);
    }
    mem_write(stash + uint64_t(line_index), line);
  }
  std::printf("  stash: %d keys placed\n", stash_keys_);
}

void Bench::clear_counts() {
  for (int64_t& count : s().status_count) count = 0;
  for (int64_t& count : s().kick_count) count = 0;
}

std::string rate_text(double per_cycle) {
  char text[80];
  std::snprintf(text, sizeof(text), "%.3f per cycle, %.1f M/s at %.0f MHz", per_cycle,
                per_cycle * kClockMhz, kClockMhz);
  return text;
}

// Lookups of present keys on a table image at the fill load
void Bench::run_lookups(int fill_pct, int64_t lookups) {
  start_test("lookup");
  int64_t slots_total = int64_t(kSlots) << s().log2_buckets;
  s().key_stream = 1;
  int64_t image_keys = slots_total * fill_pct / 100;
  place_image(image_keys);
  if (stash_keys_ > 0) place_stash(image_keys);
  s().next_miss = image_keys + stash_keys_;
  enable_table(kLookupTable, stash_keys_ == 0);
  clear_counts();
  s().total_done = 0;
  tb_perf_mem_reset_stats();
  tb_perf_probe_reset();
  tb_perf_probe_enable(1);
  bool ok = pump(lookups, kOpLookup, kLookupTable, "lookups", 10, false);
  tb_perf_probe_enable(0);
  if (!ok) {
    tb_perf_probe_report(s().total_done);
    std::printf("perf: lookups not measured, the run stopped [make perf]\n");
    end_test("lookup", false);
    return;
  }
  const int64_t* at = s().cycles_at;
  double rate = double(lookups) / double(at[100] - at[0]);
  double sustained = double(lookups) * 0.8 / double(at[90] - at[10]);
  std::printf("  lookups: %" PRId64 " in %" PRId64 " cycles, %s\n", lookups, at[100] - at[0],
              rate_text(rate).c_str());
  std::printf("  lookups: sustained (10%% to 90%% of the run) %s\n", rate_text(sustained).c_str());
  tb_perf_probe_report(lookups);
  double utilization[2];
  for (int port = 0; port < 2; port++) {
    long long transfers;
    long long port_cycles;
    int read_max;
    int write_max;
    tb_perf_mem_get_stats(port, &transfers, &port_cycles, &read_max, &write_max);
    utilization[port] = port_cycles == 0 ? 0.0 : double(transfers) / double(port_cycles);
  }
  std::printf("perf: port utilization %.3f and %.3f lines per cycle in the lookup run, "
              "2^%d buckets [make perf]\n",
              utilization[0], utilization[1], s().log2_buckets);
  int64_t found = s().status_count[kStFound];
  int64_t missed = s().status_count[kStNotFound];
  if (found + missed != lookups || (miss_pct_ == 0 && missed != 0))
    error("%" PRId64 " of %" PRId64 " lookups found their key and %" PRId64 " missed", found,
          lookups, missed);
  std::printf("perf: lookups %.1f M/s (target 150 M/s), 2^%d buckets at %d%% load, %d stash keys, "
              "%.1f%% misses [make perf]\n",
              sustained * kClockMhz, s().log2_buckets, fill_pct, stash_keys_,
              100.0 * double(missed) / double(lookups));
  end_test("lookup", sustained >= 0.375);
}

// Read one statistics counter of the insert table
void Bench::read_stat(int offset, uint32_t& value) {
  int resp;
  reg_read(uint16_t(codes_.stat_base + codes_.stat_stride * kInsertTable + offset), value, resp);
  if (resp != 0) error("statistics register 0x%04x: response %d", offset, resp);
}

void print_kicks(const int64_t* kicks) {
  std::printf("  inserts: kicks 0..8:");
  for (int n = 0; n <= kKickLimit; n++) std::printf(" %" PRId64, kicks[n]);
  std::printf("\n");
}

// Fill an empty table to the fill load, then on to the stretch load
void Bench::run_fill(int fill_pct, int stretch_pct, bool resume) {
  int64_t slots_total = int64_t(kSlots) << s().log2_buckets;
  int64_t fill_keys = slots_total * fill_pct / 100;
  int64_t stretch_keys = slots_total * stretch_pct / 100 - fill_keys;
  if (!resume) {
    start_test("insert");
    s().key_stream = 2;
    s().next_key = 0;
    enable_table(kInsertTable);
    clear_counts();
    s().total_done = 0;
    tb_perf_mem_reset_stats();
    tb_perf_probe_reset();
    tb_perf_probe_enable(1);
  }
  bool ok = pump(fill_keys, kOpInsert, kInsertTable, "inserts", 5, resume);
  saving_ = false;
  tb_perf_probe_enable(0);
  if (!ok) {
    print_kicks(s().kick_count);
    tb_perf_probe_report(s().total_done);
    std::printf("perf: inserts not measured, the fill stopped at %" PRId64 " of %" PRId64
                " inserts [make perf]\n",
                s().total_done, fill_keys);
    end_test("insert", false);
    std::printf("perf: load factor not measured, the fill did not finish [make perf]\n");
    s().tests_failed++;
    return;
  }
  const int64_t* at = s().cycles_at;
  int64_t fill_cycles = at[100] - at[0];
  double rate = double(fill_keys) / double(fill_cycles);
  std::printf("  inserts: %" PRId64 " from empty to %d%% load in %" PRId64 " cycles, %s\n",
              fill_keys, fill_pct, fill_cycles, rate_text(rate).c_str());
  for (int pct = 10; pct <= 100; pct += 10)
    std::printf("  inserts: %3d%% to %3d%% of the fill at %s\n", pct - 10, pct,
                rate_text(double(fill_keys) / 10.0 / double(at[pct] - at[pct - 10])).c_str());
  print_kicks(s().kick_count);
  tb_perf_probe_report(fill_keys);
  std::printf("perf: inserts %.1f M/s (target 40 M/s), 2^%d buckets filled to %d%% [make perf]\n",
              rate * kClockMhz, s().log2_buckets, fill_pct);
  end_test("insert", rate >= 0.1);

  // Go on to the stretch load
  start_test("load_factor");
  tb_perf_probe_reset();
  tb_perf_probe_enable(1);
  ok = pump(stretch_keys, kOpInsert, kInsertTable, "stretch", 20, false);
  tb_perf_probe_enable(0);
  int64_t stash_seen = s().status_count[kStInsertedStash];
  int64_t full_seen = s().status_count[kStTableFull];

  // Cross-check the statistics registers with the completions
  uint32_t inserts_reg;
  uint32_t stash_reg;
  uint32_t retries_reg;
  uint32_t kicks_reg;
  bool stats_ok = true;
  read_stat(codes_.stat_inserts, inserts_reg);
  read_stat(codes_.stat_stash_inserts, stash_reg);
  read_stat(codes_.stat_retries, retries_reg);
  if (int64_t(inserts_reg) != fill_keys + stretch_keys) {
    error("INSERTS reads %u, %" PRId64 " inserts completed", inserts_reg, fill_keys + stretch_keys);
    stats_ok = false;
  }
  if (int64_t(stash_reg) != stash_seen) {
    error("STASH_INSERTS reads %u, %" PRId64 " completions gave INSERTED_STASH", stash_reg,
          stash_seen);
    stats_ok = false;
  }
  for (int n = 0; n <= kKickLimit; n++) {
    read_stat(codes_.stat_kicks0 + 4 * n, kicks_reg);
    if (int64_t(kicks_reg) != s().kick_count[n]) {
      error("KICKS_%d reads %u, %" PRId64 " completions had %d kicks", n, kicks_reg,
            s().kick_count[n], n);
      stats_ok = false;
    }
  }
  std::printf("  load factor: %" PRId64 " inserts to %d%% load, %u to the stash, %" PRId64
              " TABLE_FULL, %u retries\n",
              fill_keys + stretch_keys, stretch_pct, stash_reg, full_seen, retries_reg);
  std::printf("  load factor: statistics registers %s the completions\n",
              stats_ok ? "match" : "do not match");
  tb_perf_probe_report(stretch_keys);
  std::printf("perf: stash inserts %" PRId64 " in %" PRId64
              " (%.3f per 1,000, target under 1), 2^%d buckets filled to %d%% [make perf]\n",
              stash_seen + full_seen, fill_keys + stretch_keys,
              1000.0 * double(stash_seen + full_seen) / double(fill_keys + stretch_keys),
              s().log2_buckets, stretch_pct);
  end_test("load_factor", ok && (stash_seen + full_seen) * 1000 < fill_keys + stretch_keys);
}

// Write the model, the card memory and the bench state to one file. The
// file is written under a temporary name and renamed, so a run stopped
// while saving leaves the previous save whole.
void Bench::save(int pct) {
  char name[64];
  std::snprintf(name, sizeof(name), "/fill_%03d.sav", pct);
  std::string path = save_dir_ + name;
  std::string partial = path + ".part";
  {
    VerilatedSave out;
    out.open(partial.c_str());
    if (!out.isOpen()) {
      error("cannot write %s", partial.c_str());
      return;
    }
    uint32_t magic = kSaveMagic;
    out.write(&magic, sizeof(magic));
    out.write(state_.get(), sizeof(State));
    tb_perf_mem_save(out);
    out << context_ << *top_;
    out.close();
  }
  if (std::rename(partial.c_str(), path.c_str()) != 0) {
    error("cannot rename %s", partial.c_str());
    return;
  }
  std::printf("  saved at cycle %" PRId64 " to %s\n", s().cycle, path.c_str());
  std::fflush(stdout);
}

bool Bench::restore(const std::string& path) {
  VerilatedRestore in;
  in.open(path.c_str());
  if (!in.isOpen()) {
    std::printf("ERROR: cannot read %s\n", path.c_str());
    return false;
  }
  uint32_t magic = 0;
  in.read(&magic, sizeof(magic));
  if (magic != kSaveMagic) {
    std::printf("ERROR: %s is not a saved fill of this bench\n", path.c_str());
    return false;
  }
  State settings = s();
  in.read(state_.get(), sizeof(State));
  tb_perf_mem_restore(in);
  in >> context_ >> *top_;
  in.close();
  if (s().log2_buckets != settings.log2_buckets || s().retry_limit != settings.retry_limit ||
      s().fill_pct != settings.fill_pct || s().stretch_pct != settings.stretch_pct) {
    std::printf("ERROR: %s was saved with other settings (2^%d buckets, fill %d%%, stretch %d%%, "
                "retry limit %d)\n",
                path.c_str(), s().log2_buckets, s().fill_pct, s().stretch_pct, s().retry_limit);
    return false;
  }
  std::printf("perf bench: resumed from %s at cycle %" PRId64 ", %" PRId64 " inserts done\n",
              path.c_str(), s().cycle, s().total_done);
  return true;
}

int plusarg_int(VerilatedContext* context, const char* name, int fallback) {
  std::string match = std::string("+") + name + "=";
  const char* text = context->commandArgsPlusMatch(match.c_str() + 1);
  if (!text || !*text) return fallback;
  return std::atoi(text + match.size());
}

std::string plusarg_text(VerilatedContext* context, const char* name, const char* fallback) {
  std::string match = std::string("+") + name + "=";
  const char* text = context->commandArgsPlusMatch(match.c_str() + 1);
  if (!text || !*text) return fallback;
  return std::string(text + match.size());
}

int Bench::run(int argc, char** argv) {
  (void)argc;
  (void)argv;
  svSetScope(svGetScopeFromName("TOP.tb_perf"));
  codes_ = Codes{code_of("MOVE_LOG_LINES"),
                 code_of("MOVE_LOG_BASE_LO"), code_of("MOVE_LOG_BASE_HI"), code_of("TDESC_BASE"),
                 code_of("TDESC_STRIDE"), code_of("TDESC_BASE_LO"), code_of("TDESC_BASE_HI"),
                 code_of("TDESC_STASH_LO"), code_of("TDESC_STASH_HI"), code_of("TDESC_CFG"),
                 code_of("TDESC_SEED1"), code_of("TDESC_SEED2"), code_of("TCFG_KICK_LSB"),
                 code_of("TCFG_RETRY_LSB"), code_of("TCFG_BUDGET_LSB"), code_of("TCTL_BASE"),
                 code_of("TCTL_STRIDE"), code_of("TCTL_CTRL"), code_of("TCTL_STATUS"),
                 code_of("TSTATUS_READY"), code_of("QUEUE_BASE"), code_of("QUEUE_STRIDE"),
                 code_of("Q_SQ_BASE_LO"), code_of("Q_SQ_BASE_HI"), code_of("Q_CQ_BASE_LO"),
                 code_of("Q_CQ_BASE_HI"), code_of("Q_SIZE"), code_of("Q_CTRL"),
                 code_of("Q_COAL"), code_of("Q_SQ_TAIL"), code_of("Q_CQ_HEAD"),
                 code_of("STAT_BASE"), code_of("STAT_STRIDE"), code_of("STAT_INSERTS"),
                 code_of("STAT_STASH_INSERTS"), code_of("STAT_RETRIES"), code_of("STAT_KICKS0")};

  s().log2_buckets = plusarg_int(context_, "LOG2_BUCKETS", 20);
  std::string runs = plusarg_text(context_, "RUNS", "lookup,insert");
  s().fill_pct = plusarg_int(context_, "FILL_PCT", 90);
  s().stretch_pct = plusarg_int(context_, "STRETCH_PCT", 93);
  s().retry_limit = plusarg_int(context_, "RETRY_LIMIT", 2);
  int64_t lookups = plusarg_int(context_, "LOOKUPS", 200000);
  random_.seed(uint64_t(context_->randSeed()));
  save_dir_ = plusarg_text(context_, "SAVE_DIR", "");
  miss_pct_ = plusarg_int(context_, "MISS_PCT", 0);
  stash_keys_ = plusarg_int(context_, "STASH_KEYS", 0);
  if (miss_pct_ < 0 || miss_pct_ > 100 || stash_keys_ < 0 || stash_keys_ > 32) {
    std::printf("perf bench: MISS_PCT must be 0 to 100 and STASH_KEYS 0 to 32\n");
    return 2;
  }
  std::string resume_from = plusarg_text(context_, "RESUME", "");
  bool do_lookup = runs == "lookup" || runs == "lookup,insert";
  bool do_insert = runs == "insert" || runs == "lookup,insert";
  if (!save_dir_.empty()) {
    mkdir(save_dir_.c_str(), 0777);
    saving_ = true;
  }

  if (!resume_from.empty()) {
    if (!restore(resume_from)) return 1;
    run_fill(s().fill_pct, s().stretch_pct, true);
  } else {
    std::printf("perf bench: 2^%d buckets, runs %s, memory latency %d cycles\n", s().log2_buckets,
                runs.c_str(), kLatency);
    apply_reset();
    tb_perf_mem_set_latency(kLatency);
    setup_block();
    enable_queues();
    if (do_lookup) run_lookups(s().fill_pct, lookups);
    if (do_insert) run_fill(s().fill_pct, s().stretch_pct, false);
  }

  std::printf("%d passed, %d failed\n", s().tests_passed, s().tests_failed);
  top_->final();
  if (s().tests_failed != 0 || error_count() != 0) {
    std::printf("%%Error: %d checks failed\n", error_count());
    return 1;
  }
  return 0;
}

}  // namespace

int main(int argc, char** argv) {
  // Print each line as it comes, because a long run is followed through tee
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  auto top = std::make_unique<Vtb_perf>(context.get(), "TOP");
  Bench bench(context.get(), top.get());
  int status = bench.run(argc, argv);
  std::fflush(stdout);
  return status;
}
