// Register block test: offsets, reset values and field masks come from the software header.

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "Vawl_cfg_harness.h"
#include "verilated.h"
#include "verilated_cov.h"

extern "C" {
#include "awl_regs.h"
}

namespace {

// CLASS AND OPERATION ENCODINGS (awl_pkg)
constexpr uint32_t CLS_RD = 0;
constexpr uint32_t CLS_WB = 1;
constexpr uint32_t CLS_ST = 2;
constexpr uint32_t CLS_MT = 3;
constexpr uint32_t OP_CLEAN = 3;
constexpr uint32_t OP_INVALIDATE = 4;
constexpr uint32_t CLS_IN = 4;

std::unique_ptr<VerilatedContext> context;
std::unique_ptr<Vawl_cfg_harness> top;
uint64_t cycle = 0;
uint32_t rng_state = 1;

uint32_t rnd() {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 17;
  rng_state ^= rng_state << 5;
  return rng_state;
}

uint32_t rnd_range(uint32_t lo, uint32_t hi) { return lo + rnd() % (hi - lo + 1); }

// CHECKS
int errors = 0;
int passed = 0;
int failed = 0;

void check(bool ok, const std::string& what) {
  if (!ok) {
    if (errors < 20)
      std::printf("  error at cycle %llu: %s\n", (unsigned long long)cycle, what.c_str());
    errors++;
  }
}

std::string hex(uint64_t value) {
  char text[32];
  std::snprintf(text, sizeof text, "0x%llx", (unsigned long long)value);
  return text;
}

void check_eq(uint64_t got, uint64_t expected, const std::string& what) {
  check(got == expected, what + ": got " + hex(got) + ", expected " + hex(expected));
}

void run_test(const char* name, const std::function<void()>& body) {
  errors = 0;
  body();
  if (errors == 0) {
    std::printf("PASS %s\n", name);
    passed++;
  } else {
    std::printf("FAIL %s (%d errors)\n", name, errors);
    failed++;
  }
}

// ENVIRONMENT
// Models the ingress and the write-back entries around the maintenance engine: accepted
// operations commit after a random delay, some are returned once, and some take a write-back
// entry that is freed later.
struct Commit {
  bool ret = false;
  uint32_t cls = CLS_RD;
  bool hit = false;
  bool evict = false;
  bool wb_alloc = false;
  uint32_t wb = 0;
  bool occ_inc = false;
  bool occ_dec = false;
  uint32_t pid = 0;
  uint32_t dec_pid = 0;
};

struct MaintOp {
  uint32_t set;
  uint32_t way;
  uint32_t opcode;
  bool by_pid;
  uint32_t pid;
  bool returned = false;
};

struct Env {
  uint32_t sets = 0;
  uint32_t ways = 0;
  uint32_t wb_entries = 0;
  uint32_t ready_pct = 70;
  uint32_t return_pct = 10;
  uint32_t alloc_pct = 30;
  uint32_t max_delay = 12;
  uint32_t max_free_delay = 150;
  bool auto_commit = true;
  bool last_alloc = false;      // the last maintenance commit takes an entry freed late
  uint32_t background_pct = 0;  // cycles with another commit that takes an entry
  std::deque<Commit> commit_q;
  std::multimap<uint64_t, MaintOp> in_flight;
  std::multimap<uint64_t, uint32_t> frees;
  std::vector<MaintOp> issued;
  uint32_t wb_busy = 0;
  uint32_t mt_commits = 0;
  uint32_t mt_returns = 0;
  uint64_t last_commit_cycle = 0;
  uint32_t busy_at_last_commit = 0;
  std::map<uint32_t, uint64_t> freed_at;  // entry -> first cycle it shows free
  uint64_t irq_rise = 0;
  bool irq_prev = false;
  uint64_t tbl_wr_cycles = 0;
  uint32_t tbl_wr_idx = 0;
} env;

void drive_commit(const Commit* commit) {
  top->c_valid = commit != nullptr;
  top->c_ret = commit && commit->ret;
  top->c_cls = commit ? commit->cls : 0;
  top->c_hit = commit && commit->hit;
  top->c_evict = commit && commit->evict;
  top->c_wb_alloc = commit && commit->wb_alloc;
  top->c_wb = commit ? commit->wb : 0;
  top->c_occ_inc = commit && commit->occ_inc;
  top->c_occ_dec = commit && commit->occ_dec;
  top->c_pid = commit ? commit->pid : 0;
  top->c_dec_pid = commit ? commit->dec_pid : 0;
}

uint32_t free_entry() {
  std::vector<uint32_t> candidates;
  for (uint32_t e = 0; e < env.wb_entries; e++)
    if (!(env.wb_busy & (1u << e))) candidates.push_back(e);
  if (candidates.empty()) return UINT32_MAX;
  return candidates[rnd() % candidates.size()];
}

// One clock cycle. Inputs set by the caller hold through the rising edge.
void tick() {
  // maintenance operations that are due commit ahead of queued commits
  Commit commit;
  bool have_commit = false;
  bool mt_commit = false;
  bool long_free = false;
  auto due = env.in_flight.begin();
  if (env.auto_commit && due != env.in_flight.end() && due->first <= cycle) {
    MaintOp op = due->second;
    env.in_flight.erase(due);
    commit.cls = CLS_MT;
    if (!op.returned && rnd_range(1, 100) <= env.return_pct) {
      commit.ret = true;
      op.returned = true;
      env.in_flight.emplace(cycle + rnd_range(1, env.max_delay), op);
      env.mt_returns++;
    } else {
      mt_commit = true;
      bool last = env.mt_commits + 1 == env.sets * env.ways;
      uint32_t entry = free_entry();
      if (entry != UINT32_MAX && (rnd_range(1, 100) <= env.alloc_pct || (last && env.last_alloc))) {
        commit.wb_alloc = true;
        commit.wb = entry;
        long_free = last && env.last_alloc;
      }
    }
    have_commit = true;
  } else if (!env.commit_q.empty()) {
    commit = env.commit_q.front();
    env.commit_q.pop_front();
    have_commit = true;
  } else if (env.background_pct && rnd_range(1, 100) <= env.background_pct) {
    // other traffic that takes write-back entries, also while a command waits for its entries
    uint32_t entry = free_entry();
    if (entry != UINT32_MAX) {
      commit.wb_alloc = true;
      commit.wb = entry;
      have_commit = true;
    }
  }
  drive_commit(have_commit ? &commit : nullptr);

  top->wb_free = ~env.wb_busy & ((1u << env.wb_entries) - 1u);
  // the ingress holds four maintenance operations
  top->mt_ready = env.in_flight.size() < 4 && rnd_range(1, 100) <= env.ready_pct;
  top->eval();

  // handshakes and outputs seen at this edge
  // nothing is accepted from a block in reset
  if (top->rst_n && top->mt_valid && top->mt_ready) {
    MaintOp op{};
    op.set = (uint32_t)top->mt_line;
    op.way = top->mt_way;
    op.opcode = top->mt_opcode;
    op.by_pid = top->mt_by_pid;
    op.pid = top->mt_pid;
    check_eq(top->mt_cls, CLS_MT, "maintenance operation class");
    check_eq(top->mt_line >> 32, 0, "maintenance line above the set index");
    env.issued.push_back(op);
    env.in_flight.emplace(cycle + rnd_range(4, env.max_delay), op);
  }
  if (top->rst_n && top->tbl_wr) {
    env.tbl_wr_cycles++;
    env.tbl_wr_idx = top->tbl_wr_idx;
  }
  if (mt_commit) {
    env.mt_commits++;
    env.last_commit_cycle = cycle;
    env.busy_at_last_commit = env.wb_busy | (commit.wb_alloc ? (1u << commit.wb) : 0u);
  }

  top->clk = 1;
  top->eval();
  top->clk = 0;
  top->eval();
  cycle++;

  // write-back entries change like registered state
  if (have_commit && commit.wb_alloc && !commit.ret) {
    env.wb_busy |= 1u << commit.wb;
    uint32_t delay = rnd_range(1, env.max_free_delay) + (long_free ? env.max_free_delay : 0);
    env.frees.emplace(cycle + delay, commit.wb);
  }
  for (auto it = env.frees.begin(); it != env.frees.end() && it->first <= cycle;) {
    env.wb_busy &= ~(1u << it->second);
    auto seen = env.freed_at.find(it->second);
    if (seen == env.freed_at.end() || seen->second <= env.last_commit_cycle)
      env.freed_at[it->second] = cycle;
    it = env.frees.erase(it);
  }
  if (top->irq && !env.irq_prev) env.irq_rise = cycle;
  env.irq_prev = top->irq;
}

void idle(int cycles) {
  for (int i = 0; i < cycles; i++) tick();
}

void clear_events() {
  top->par_err = 0;
  top->par_lost_dirty = 0;
  top->par_inexact = 0;
  top->ecc_corr = 0;
  top->ecc_uncorr = 0;
  top->rd_err = 0;
  top->wr_err = 0;
  top->misroute = 0;
  top->hint_drop = 0;
  top->inj_data_done = 0;
  top->inj_parity_done = 0;
}

// APB MASTER
struct ApbResult {
  uint32_t data;
  bool err;
};

// One transfer with zero wait states expected. The hook runs in the access phase, before its
// clock edge, to line up an event with the write.
ApbResult apb(bool write, uint32_t addr, uint32_t data, uint32_t strb = 0xF,
              const std::function<void()>& access_hook = nullptr) {
  top->psel = 1;
  top->penable = 0;
  top->pwrite = write;
  top->paddr = addr;
  top->pwdata = write ? data : 0;
  top->pstrb = write ? strb : 0;
  tick();
  top->penable = 1;
  top->eval();
  check(top->pready, "PREADY low in the access phase at " + hex(addr));
  ApbResult result{top->prdata, top->pslverr != 0};
  if (access_hook) access_hook();
  tick();
  if (access_hook) clear_events();
  top->psel = 0;
  top->penable = 0;
  top->pwrite = 0;
  top->pstrb = 0;
  return result;
}

uint32_t rd(uint32_t addr) {
  ApbResult result = apb(false, addr, 0);
  check(!result.err, "PSLVERR on a read of " + hex(addr));
  return result.data;
}

void wr(uint32_t addr, uint32_t data) {
  ApbResult result = apb(true, addr, data);
  check(!result.err, "PSLVERR on a write of " + hex(data) + " to " + hex(addr));
}

void wr_refused(uint32_t addr, uint32_t data, uint32_t strb = 0xF) {
  ApbResult result = apb(true, addr, data, strb);
  check(result.err, "no PSLVERR on a write of " + hex(data) + " to " + hex(addr) +
                        " with strobes " + hex(strb));
}

void expect_reg(uint32_t addr, uint32_t expected, const std::string& name) {
  check_eq(rd(addr), expected, name + " at " + hex(addr));
}

// RESET
void reset(bool init_done) {
  top->rst_n = 0;
  top->psel = 0;
  top->penable = 0;
  top->init_done = init_done;
  clear_events();
  env.commit_q.clear();
  env.in_flight.clear();
  env.frees.clear();
  env.issued.clear();
  env.wb_busy = 0;
  env.mt_commits = 0;
  env.mt_returns = 0;
  idle(4);
  env.tbl_wr_cycles = 0;
  top->rst_n = 1;
}

// REGISTER TABLE
enum Access { RW, RO, W1C, WO, RW_W1C };

struct Reg {
  const char* name;
  uint32_t addr;
  uint32_t reset;
  Access access;
  uint32_t rw_mask;   // bits that read back what was written
  uint32_t w1c_mask;  // bits cleared by writing 1
};

const std::vector<Reg>& registers() {
  static const std::vector<Reg> table = {
      {"ID", AWL_REG_ID, AWL_ID_RESET, RO, 0, 0},
      {"CTRL", AWL_REG_CTRL, AWL_CTRL_RESET, RW,
       AWL_CTRL_MISROUTE_EN_MASK | AWL_CTRL_STASH_MODE_MASK, 0},
      {"ARB_WEIGHT", AWL_REG_ARB_WEIGHT, AWL_ARB_WEIGHT_RESET, RW,
       AWL_ARB_WEIGHT_RD_MASK | AWL_ARB_WEIGHT_WB_MASK | AWL_ARB_WEIGHT_ST_MASK |
           AWL_ARB_WEIGHT_MT_MASK,
       0},
      {"STATUS", AWL_REG_STATUS, AWL_STATUS_RESET, RW_W1C, 0, AWL_STATUS_OCC_INEXACT_MASK},
      {"IRQ_STATUS", AWL_REG_IRQ_STATUS, AWL_IRQ_STATUS_RESET, W1C, 0, AWL_IRQ_ALL_MASK},
      {"IRQ_ENABLE", AWL_REG_IRQ_ENABLE, AWL_IRQ_ENABLE_RESET, RW, AWL_IRQ_ALL_MASK, 0},
      {"PART_SEL", AWL_REG_PART_SEL, AWL_PART_SEL_RESET, RW, AWL_PART_SEL_PID_MASK, 0},
      {"PART_MASK", AWL_REG_PART_MASK, AWL_PART_MASK_RESET, RW, AWL_PART_MASK_WAYS_MASK, 0},
      {"PART_MIN", AWL_REG_PART_MIN, AWL_PART_MIN_RESET, RW, AWL_PART_MIN_LINES_MASK, 0},
      {"PART_MAX", AWL_REG_PART_MAX, AWL_PART_MAX_RESET, RW, AWL_PART_MAX_LINES_MASK, 0},
      {"PART_CFG", AWL_REG_PART_CFG, AWL_PART_CFG_RESET, RW,
       AWL_PART_CFG_MODE_MASK | AWL_PART_CFG_NO_ALLOC_MASK, 0},
      {"PART_COMMIT", AWL_REG_PART_COMMIT, AWL_PART_COMMIT_RESET, WO, 0, 0},
      {"MAINT_CMD", AWL_REG_MAINT_CMD, AWL_MAINT_CMD_RESET, RW,
       AWL_MAINT_CMD_INVALIDATE_MASK | AWL_MAINT_CMD_BY_PID_MASK | AWL_MAINT_CMD_PID_MASK, 0},
      {"MAINT_LO_L", AWL_REG_MAINT_LO_L, AWL_MAINT_LO_L_RESET, RW, 0xFFFFFFFFu, 0},
      {"MAINT_LO_H", AWL_REG_MAINT_LO_H, AWL_MAINT_LO_H_RESET, RW, AWL_MAINT_ADDR_H_MASK, 0},
      {"MAINT_HI_L", AWL_REG_MAINT_HI_L, AWL_MAINT_HI_L_RESET, RW, 0xFFFFFFFFu, 0},
      {"MAINT_HI_H", AWL_REG_MAINT_HI_H, AWL_MAINT_HI_H_RESET, RW, AWL_MAINT_ADDR_H_MASK, 0},
      {"MAINT_STATUS", AWL_REG_MAINT_STATUS, AWL_MAINT_STATUS_RESET, RW_W1C, 0,
       AWL_MAINT_STATUS_DONE_MASK | AWL_MAINT_STATUS_WR_ERR_MASK},
      {"ECC_CORR_COUNT", AWL_REG_ECC_CORR_COUNT, AWL_COUNT_RESET, RO, 0, 0},
      {"ECC_UNCORR_COUNT", AWL_REG_ECC_UNCORR_COUNT, AWL_COUNT_RESET, RO, 0, 0},
      {"TAG_PARITY_COUNT", AWL_REG_TAG_PARITY_COUNT, AWL_COUNT_RESET, RO, 0, 0},
      {"AXI_RD_ERR_COUNT", AWL_REG_AXI_RD_ERR_COUNT, AWL_COUNT_RESET, RO, 0, 0},
      {"AXI_WR_ERR_COUNT", AWL_REG_AXI_WR_ERR_COUNT, AWL_COUNT_RESET, RO, 0, 0},
      {"MISROUTE_COUNT", AWL_REG_MISROUTE_COUNT, AWL_COUNT_RESET, RO, 0, 0},
      {"HINT_DROP_COUNT", AWL_REG_HINT_DROP_COUNT, AWL_COUNT_RESET, RO, 0, 0},
      {"LOST_DIRTY_COUNT", AWL_REG_LOST_DIRTY_COUNT, AWL_COUNT_RESET, RO, 0, 0},
      {"ECC_LOG_L", AWL_REG_ECC_LOG_L, AWL_LOG_RESET, RO, 0, 0},
      {"ECC_LOG_H", AWL_REG_ECC_LOG_H, AWL_LOG_RESET, RW_W1C, 0, AWL_LOG_VALID_MASK},
      {"TAG_PARITY_LOG", AWL_REG_TAG_PARITY_LOG, AWL_LOG_RESET, RW_W1C, 0, AWL_LOG_VALID_MASK},
      {"AXI_ERR_LOG_L", AWL_REG_AXI_ERR_LOG_L, AWL_LOG_RESET, RO, 0, 0},
      {"AXI_ERR_LOG_H", AWL_REG_AXI_ERR_LOG_H, AWL_LOG_RESET, RW_W1C, 0, AWL_LOG_VALID_MASK},
      {"MISROUTE_LOG_L", AWL_REG_MISROUTE_LOG_L, AWL_LOG_RESET, RO, 0, 0},
      {"MISROUTE_LOG_H", AWL_REG_MISROUTE_LOG_H, AWL_LOG_RESET, RW_W1C, 0, AWL_LOG_VALID_MASK},
      {"INJECT", AWL_REG_INJECT, AWL_INJECT_RESET, RW,
       AWL_INJECT_SINGLE_MASK | AWL_INJECT_DOUBLE_MASK | AWL_INJECT_PARITY_MASK, 0},
      {"HIT_COUNT", AWL_REG_HIT_COUNT, AWL_COUNT_RESET, RO, 0, 0},
      {"MISS_COUNT", AWL_REG_MISS_COUNT, AWL_COUNT_RESET, RO, 0, 0},
      {"EVICT_COUNT", AWL_REG_EVICT_COUNT, AWL_COUNT_RESET, RO, 0, 0},
      {"WB_COUNT", AWL_REG_WB_COUNT, AWL_COUNT_RESET, RO, 0, 0},
  };
  return table;
}

std::set<uint32_t> mapped_offsets() {
  std::set<uint32_t> offsets;
  for (const Reg& reg : registers()) offsets.insert(reg.addr);
  for (uint32_t p = 0; p < AWL_PARTS; p++) {
    offsets.insert(AWL_REG_OCC(p));
    offsets.insert(AWL_REG_PART_LIVE_MASK(p));
    offsets.insert(AWL_REG_PART_LIVE_MIN(p));
    offsets.insert(AWL_REG_PART_LIVE_MAX(p));
    offsets.insert(AWL_REG_PART_LIVE_CFG(p));
  }
  return offsets;
}

void expect_all_resets(uint32_t status_expected) {
  for (const Reg& reg : registers()) {
    uint32_t expected = reg.addr == AWL_REG_STATUS ? status_expected : reg.reset;
    expect_reg(reg.addr, expected, reg.name);
  }
  for (uint32_t p = 0; p < AWL_PARTS; p++) {
    expect_reg(AWL_REG_OCC(p), AWL_OCC_RESET, "OCC");
    expect_reg(AWL_REG_PART_LIVE_MASK(p), AWL_PART_LIVE_MASK_RESET, "PART_LIVE_MASK");
    expect_reg(AWL_REG_PART_LIVE_MIN(p), AWL_PART_LIVE_MIN_RESET, "PART_LIVE_MIN");
    expect_reg(AWL_REG_PART_LIVE_MAX(p), AWL_PART_LIVE_MAX_RESET, "PART_LIVE_MAX");
    expect_reg(AWL_REG_PART_LIVE_CFG(p), AWL_PART_LIVE_CFG_RESET, "PART_LIVE_CFG");
  }
}

// TESTS

void test_reset_values() {
  reset(false);
  // in reset the port drives nothing and does not answer
  top->rst_n = 0;
  top->psel = 1;
  top->penable = 1;
  top->paddr = AWL_REG_ID;
  for (int i = 0; i < 3; i++) {
    tick();
    check(!top->pready && !top->pslverr && top->prdata == 0, "APB outputs active in reset");
    check(!top->irq && !top->mt_valid && !top->tbl_wr && !top->inj_single && !top->inj_double &&
              !top->inj_parity,
          "control output active in reset");
  }
  top->psel = 0;
  top->penable = 0;
  top->rst_n = 1;

  // first cycle after reset, during the tag init walk
  expect_reg(AWL_REG_ID, AWL_ID_RESET, "ID in the first access after reset");
  expect_all_resets(AWL_STATUS_RESET);
  check_eq(top->misroute_en, AWL_GET(CTRL_MISROUTE_EN, AWL_CTRL_RESET), "o_misroute_en");
  check_eq(top->stash_mode, AWL_GET(CTRL_STASH_MODE, AWL_CTRL_RESET), "o_stash_mode");
  check_eq(top->weight_rd, AWL_GET(ARB_WEIGHT_RD, AWL_ARB_WEIGHT_RESET), "o_weight_rd");
  check_eq(top->weight_wb, AWL_GET(ARB_WEIGHT_WB, AWL_ARB_WEIGHT_RESET), "o_weight_wb");
  check_eq(top->weight_st, AWL_GET(ARB_WEIGHT_ST, AWL_ARB_WEIGHT_RESET), "o_weight_st");
  check_eq(top->weight_mt, AWL_GET(ARB_WEIGHT_MT, AWL_ARB_WEIGHT_RESET), "o_weight_mt");

  top->init_done = 1;
  expect_reg(AWL_REG_STATUS, AWL_STATUS_INIT_DONE_MASK, "STATUS.INIT_DONE after the walk");
}

void test_stalled_access_after_reset() {
  // A master that enters the access phase while the block is still in reset gets a wait state
  // and then a normal transfer.
  reset(true);
  top->rst_n = 0;
  top->psel = 1;
  top->penable = 0;
  top->pwrite = 0;
  top->paddr = AWL_REG_ID;
  tick();
  top->rst_n = 1;
  top->penable = 1;
  int waited = 0;
  for (;;) {
    top->eval();
    if (top->pready) break;
    tick();
    if (++waited > 4) break;
  }
  check(top->pready, "no PREADY for an access phase begun in reset");
  check_eq(top->prdata, AWL_ID_RESET, "ID read by the access phase begun in reset");
  tick();
  top->psel = 0;
  top->penable = 0;
}

void test_read_write_masks() {
  reset(true);
  for (const Reg& reg : registers()) {
    if (reg.access != RW) continue;
    uint32_t all = reg.addr == AWL_REG_MAINT_CMD ? ~AWL_MAINT_CMD_START_MASK : 0xFFFFFFFFu;
    uint32_t pattern = 0x25A55A5Au & all;
    wr(reg.addr, all);
    expect_reg(reg.addr, reg.rw_mask, std::string(reg.name) + " after writing ones");
    wr(reg.addr, 0);
    expect_reg(reg.addr, 0, std::string(reg.name) + " after writing zeros");
    wr(reg.addr, pattern);
    expect_reg(reg.addr, pattern & reg.rw_mask, std::string(reg.name) + " after a pattern");
    wr(reg.addr, reg.reset);
  }
  // write-only and W1C registers keep reading their reset value after ones are written
  wr(AWL_REG_PART_COMMIT, 0xFFFFFFFEu);
  expect_reg(AWL_REG_PART_COMMIT, 0, "PART_COMMIT reads zero");
  for (const Reg& reg : registers()) {
    if (reg.access != W1C && reg.access != RW_W1C) continue;
    wr(reg.addr, 0xFFFFFFFFu);
    uint32_t expected = reg.addr == AWL_REG_STATUS ? AWL_STATUS_INIT_DONE_MASK : reg.reset;
    expect_reg(reg.addr, expected, std::string(reg.name) + " after writing ones");
  }
}

void test_read_only() {
  reset(true);
  for (const Reg& reg : registers()) {
    if (reg.access != RO) continue;
    uint32_t before = rd(reg.addr);
    wr_refused(reg.addr, ~before);
    expect_reg(reg.addr, before, std::string(reg.name) + " after a refused write");
  }
  for (uint32_t p = 0; p < AWL_PARTS; p += 7) {
    wr_refused(AWL_REG_OCC(p), 0x1234u);
    wr_refused(AWL_REG_PART_LIVE_MASK(p), 0x0u);
    wr_refused(AWL_REG_PART_LIVE_MIN(p), 0x1u);
    wr_refused(AWL_REG_PART_LIVE_MAX(p), 0x2u);
    wr_refused(AWL_REG_PART_LIVE_CFG(p), 0x3u);
    expect_reg(AWL_REG_PART_LIVE_MASK(p), AWL_PART_LIVE_MASK_RESET, "PART_LIVE_MASK after write");
    expect_reg(AWL_REG_PART_LIVE_CFG(p), AWL_PART_LIVE_CFG_RESET, "PART_LIVE_CFG after write");
  }
  check_eq(env.tbl_wr_cycles, 0, "table writes from refused accesses");
}

void test_strobes() {
  reset(true);
  for (uint32_t strb = 0; strb < 0xF; strb++) {
    wr_refused(AWL_REG_CTRL, 0, strb);
    wr_refused(AWL_REG_IRQ_ENABLE, AWL_IRQ_ALL_MASK, strb);
    wr_refused(AWL_REG_PART_COMMIT, AWL_PART_COMMIT_APPLY_MASK, strb);
    wr_refused(AWL_REG_MAINT_CMD, AWL_MAINT_CMD_START_MASK, strb);
    wr_refused(AWL_REG_INJECT, AWL_INJECT_PARITY_MASK, strb);
  }
  expect_reg(AWL_REG_CTRL, AWL_CTRL_RESET, "CTRL after partial strobes");
  expect_reg(AWL_REG_IRQ_ENABLE, AWL_IRQ_ENABLE_RESET, "IRQ_ENABLE after partial strobes");
  expect_reg(AWL_REG_MAINT_STATUS, AWL_MAINT_STATUS_RESET, "MAINT_STATUS after partial strobes");
  expect_reg(AWL_REG_INJECT, AWL_INJECT_RESET, "INJECT after partial strobes");
  check_eq(env.tbl_wr_cycles, 0, "table writes from partial strobes");
  check(!top->mt_valid, "maintenance started by a partial write");
}

void test_undecoded() {
  reset(true);
  std::set<uint32_t> mapped = mapped_offsets();
  int unmapped = 0;
  for (uint32_t addr = 0; addr < 0x1000; addr += 4) {
    if (mapped.count(addr)) {
      ApbResult result = apb(false, addr, 0);
      check(!result.err, "PSLVERR on the mapped register " + hex(addr));
      continue;
    }
    unmapped++;
    ApbResult result = apb(false, addr, 0);
    check(result.err, "no PSLVERR on a read of the undecoded address " + hex(addr));
    check_eq(result.data, 0, "read data of an undecoded address");
    wr_refused(addr, 0xFFFFFFFFu);
  }
  // byte address bits 1:0 are ignored
  check_eq(apb(false, AWL_REG_ID | 3u, 0).data, AWL_ID_RESET, "ID read at offset 3");
  check(unmapped > 0, "no undecoded address tried");
  expect_all_resets(AWL_STATUS_INIT_DONE_MASK);
  check_eq(env.tbl_wr_cycles, 0, "table writes from undecoded accesses");
}

void test_irq_and_w1c() {
  reset(true);
  struct Event {
    const char* name;
    uint32_t mask;
    std::function<void()> raise;
  };
  std::vector<Event> events = {
      {"ECC_CORR", AWL_IRQ_ECC_CORR_MASK, [] { top->ecc_corr = 1; }},
      {"ECC_UNCORR", AWL_IRQ_ECC_UNCORR_MASK, [] { top->ecc_uncorr = 2; }},
      {"TAG_PARITY", AWL_IRQ_TAG_PARITY_MASK, [] { top->par_err = 1; }},
      {"AXI_RD", AWL_IRQ_AXI_RD_MASK, [] { top->rd_err = 1; }},
      {"AXI_WR", AWL_IRQ_AXI_WR_MASK, [] { top->wr_err = 1; }},
      {"MISROUTE", AWL_IRQ_MISROUTE_MASK, [] { top->misroute = 1; }},
      {"HINT_DROP", AWL_IRQ_HINT_DROP_MASK, [] { top->hint_drop = 1; }},
      {"LOST_DIRTY", AWL_IRQ_LOST_DIRTY_MASK, [] { top->par_lost_dirty = 1; }},
  };
  for (const Event& event : events) {
    event.raise();
    tick();
    clear_events();
    tick();
    expect_reg(AWL_REG_IRQ_STATUS, event.mask, std::string("IRQ_STATUS after ") + event.name);
    check(!top->irq, std::string("interrupt with its enable clear: ") + event.name);
    wr(AWL_REG_IRQ_ENABLE, event.mask);
    tick();
    check(top->irq, std::string("no interrupt with its enable set: ") + event.name);
    wr(AWL_REG_IRQ_ENABLE, AWL_IRQ_ALL_MASK & ~event.mask);
    tick();
    check(!top->irq, std::string("interrupt after its enable cleared: ") + event.name);
    wr(AWL_REG_IRQ_STATUS, AWL_IRQ_ALL_MASK & ~event.mask);
    expect_reg(AWL_REG_IRQ_STATUS, event.mask, "IRQ_STATUS after clearing other bits");
    wr(AWL_REG_IRQ_STATUS, event.mask);
    expect_reg(AWL_REG_IRQ_STATUS, 0, std::string("IRQ_STATUS after its clear: ") + event.name);
    wr(AWL_REG_IRQ_ENABLE, 0);
  }

  // an event in the cycle of its clear stays set
  wr(AWL_REG_IRQ_ENABLE, AWL_IRQ_ALL_MASK);
  apb(true, AWL_REG_IRQ_STATUS, AWL_IRQ_MISROUTE_MASK, 0xF, [] { top->misroute = 1; });
  expect_reg(AWL_REG_IRQ_STATUS, AWL_IRQ_MISROUTE_MASK,
             "IRQ_STATUS with an event during its clear");
  check(top->irq, "interrupt lost to a clear in the cycle of its event");
  wr(AWL_REG_IRQ_STATUS, AWL_IRQ_ALL_MASK);
  tick();
  check(!top->irq, "interrupt after every status bit cleared");
  wr(AWL_REG_IRQ_ENABLE, 0);

  // sticky inexact occupancy flag
  top->par_inexact = 1;
  tick();
  clear_events();
  expect_reg(AWL_REG_STATUS, AWL_STATUS_INIT_DONE_MASK | AWL_STATUS_OCC_INEXACT_MASK,
             "STATUS.OCC_INEXACT");
  wr(AWL_REG_STATUS, AWL_STATUS_INIT_DONE_MASK);
  expect_reg(AWL_REG_STATUS, AWL_STATUS_INIT_DONE_MASK | AWL_STATUS_OCC_INEXACT_MASK,
             "STATUS.OCC_INEXACT after writing 1 to INIT_DONE only");
  wr(AWL_REG_STATUS, AWL_STATUS_OCC_INEXACT_MASK);
  expect_reg(AWL_REG_STATUS, AWL_STATUS_INIT_DONE_MASK, "STATUS after clearing OCC_INEXACT");
}

void test_counters_and_logs() {
  reset(true);
  const uint64_t lines[4] = {0x3ABCDEF0123ull, 0x12345678ull, 0x2FFFFFFFFFFull, 0x100000001ull};
  top->ecc_line0 = lines[0];
  top->ecc_line1 = lines[1];
  top->ecc_line2 = lines[2];
  top->ecc_line3 = lines[3];

  // several banks in one cycle: all counted, lowest bank logged
  top->ecc_corr = 0xE;
  tick();
  clear_events();
  expect_reg(AWL_REG_ECC_CORR_COUNT, 3, "ECC_CORR_COUNT after three banks");
  expect_reg(AWL_REG_ECC_LOG_L, (uint32_t)lines[1], "ECC_LOG_L");
  expect_reg(AWL_REG_ECC_LOG_H, AWL_LOG_VALID_MASK | (uint32_t)(lines[1] >> 32), "ECC_LOG_H");

  // an uncorrectable error is logged ahead of a corrected one
  top->ecc_corr = 0x1;
  top->ecc_uncorr = 0xC;
  tick();
  clear_events();
  expect_reg(AWL_REG_ECC_CORR_COUNT, 4, "ECC_CORR_COUNT");
  expect_reg(AWL_REG_ECC_UNCORR_COUNT, 2, "ECC_UNCORR_COUNT");
  expect_reg(AWL_REG_ECC_LOG_L, (uint32_t)lines[2], "ECC_LOG_L after an uncorrectable error");
  expect_reg(AWL_REG_ECC_LOG_H,
             AWL_LOG_VALID_MASK | AWL_ECC_LOG_H_UNCORR_MASK | (uint32_t)(lines[2] >> 32),
             "ECC_LOG_H after an uncorrectable error");
  wr(AWL_REG_ECC_LOG_H, AWL_LOG_VALID_MASK);
  expect_reg(AWL_REG_ECC_LOG_H, AWL_ECC_LOG_H_UNCORR_MASK | (uint32_t)(lines[2] >> 32),
             "ECC_LOG_H after its VALID clear");

  // tag parity
  top->par_err = 1;
  top->par_err_set = 0x5A3;
  top->par_err_way = 0xB;
  tick();
  clear_events();
  expect_reg(AWL_REG_TAG_PARITY_COUNT, 1, "TAG_PARITY_COUNT");
  expect_reg(AWL_REG_TAG_PARITY_LOG,
             AWL_LOG_VALID_MASK | AWL_SET(TAG_PARITY_LOG_WAY, 0xB) |
                 AWL_SET(TAG_PARITY_LOG_SET, 0x5A3),
             "TAG_PARITY_LOG");
  // a new event during the VALID clear keeps VALID and overwrites the log
  top->par_err_set = 0x011;
  top->par_err_way = 0x2;
  apb(true, AWL_REG_TAG_PARITY_LOG, AWL_LOG_VALID_MASK, 0xF, [] { top->par_err = 1; });
  expect_reg(AWL_REG_TAG_PARITY_LOG,
             AWL_LOG_VALID_MASK | AWL_SET(TAG_PARITY_LOG_WAY, 0x2) |
                 AWL_SET(TAG_PARITY_LOG_SET, 0x011),
             "TAG_PARITY_LOG with an event during its clear");
  top->par_lost_dirty = 1;
  tick();
  clear_events();
  expect_reg(AWL_REG_LOST_DIRTY_COUNT, 1, "LOST_DIRTY_COUNT");

  // AXI errors: a write error is logged ahead of a read error in the same cycle
  top->rd_err = 1;
  top->rd_err_line = 0x0AAAA5555ull;
  tick();
  clear_events();
  expect_reg(AWL_REG_AXI_ERR_LOG_L, 0xAAAA5555u, "AXI_ERR_LOG_L after a read error");
  expect_reg(AWL_REG_AXI_ERR_LOG_H, AWL_LOG_VALID_MASK, "AXI_ERR_LOG_H after a read error");
  top->rd_err = 1;
  top->wr_err = 1;
  top->wr_err_line = 0x3FF00000001ull;
  tick();
  clear_events();
  expect_reg(AWL_REG_AXI_RD_ERR_COUNT, 2, "AXI_RD_ERR_COUNT");
  expect_reg(AWL_REG_AXI_WR_ERR_COUNT, 1, "AXI_WR_ERR_COUNT");
  expect_reg(AWL_REG_AXI_ERR_LOG_L, 0x00000001u, "AXI_ERR_LOG_L after a write error");
  expect_reg(AWL_REG_AXI_ERR_LOG_H, AWL_LOG_VALID_MASK | AWL_AXI_ERR_LOG_H_WRITE_MASK | 0x3FFu,
             "AXI_ERR_LOG_H after a write error");

  // misroutes and hint drops
  for (int i = 0; i < 5; i++) {
    top->misroute = 1;
    top->misroute_line = 0x200000000ull + i;
    top->hint_drop = (i & 1);
    tick();
    clear_events();
  }
  expect_reg(AWL_REG_MISROUTE_COUNT, 5, "MISROUTE_COUNT");
  expect_reg(AWL_REG_HINT_DROP_COUNT, 2, "HINT_DROP_COUNT");
  expect_reg(AWL_REG_MISROUTE_LOG_L, 4, "MISROUTE_LOG_L");
  expect_reg(AWL_REG_MISROUTE_LOG_H, AWL_LOG_VALID_MASK | 2u, "MISROUTE_LOG_H");
  wr(AWL_REG_MISROUTE_LOG_H, AWL_LOG_VALID_MASK);
  expect_reg(AWL_REG_MISROUTE_LOG_H, 2u, "MISROUTE_LOG_H after its VALID clear");

  // commit events
  uint32_t hits = 0, misses = 0, evicts = 0, wbs = 0;
  for (int i = 0; i < 400; i++) {
    Commit commit;
    // no maintenance commits outside a command
    const uint32_t classes[4] = {CLS_RD, CLS_WB, CLS_ST, CLS_IN};
    commit.cls = classes[rnd_range(0, 3)];
    commit.ret = rnd_range(0, 3) == 0;
    commit.hit = rnd() & 1;
    commit.evict = rnd() & 1;
    commit.wb_alloc = rnd() & 1;
    bool request = commit.cls == CLS_RD || commit.cls == CLS_WB || commit.cls == CLS_ST;
    if (!commit.ret) {
      hits += request && commit.hit;
      misses += request && !commit.hit;
      evicts += commit.evict;
      wbs += commit.wb_alloc;
    }
    env.commit_q.push_back(commit);
    if (rnd() & 1) {
      Commit returned = commit;
      returned.ret = true;
      returned.hit = true;
      returned.evict = true;
      returned.wb_alloc = true;
      env.commit_q.push_back(returned);
    }
  }
  env.max_free_delay = 1;
  while (!env.commit_q.empty()) tick();
  idle(3);
  expect_reg(AWL_REG_HIT_COUNT, hits, "HIT_COUNT");
  expect_reg(AWL_REG_MISS_COUNT, misses, "MISS_COUNT");
  expect_reg(AWL_REG_EVICT_COUNT, evicts, "EVICT_COUNT");
  expect_reg(AWL_REG_WB_COUNT, wbs, "WB_COUNT");
  env.max_free_delay = 150;

  // the counters are read-only to software
  wr_refused(AWL_REG_HIT_COUNT, 0);
  expect_reg(AWL_REG_HIT_COUNT, hits, "HIT_COUNT after a refused write");
}

void test_injection() {
  reset(true);
  wr(AWL_REG_INJECT, AWL_INJECT_SINGLE_MASK);
  check(top->inj_single && !top->inj_double && !top->inj_parity, "single-bit injection level");
  idle(5);
  check(top->inj_single, "injection level dropped before it was applied");
  top->inj_data_done = 1;
  tick();
  clear_events();
  check(!top->inj_single, "single-bit injection level after it was applied");
  expect_reg(AWL_REG_INJECT, 0, "INJECT after the single-bit injection");

  wr(AWL_REG_INJECT, AWL_INJECT_DOUBLE_MASK | AWL_INJECT_PARITY_MASK);
  check(top->inj_double && top->inj_parity, "double-bit and parity injection levels");
  top->inj_parity_done = 1;
  tick();
  clear_events();
  expect_reg(AWL_REG_INJECT, AWL_INJECT_DOUBLE_MASK, "INJECT after the parity injection");
  top->inj_data_done = 1;
  tick();
  clear_events();
  expect_reg(AWL_REG_INJECT, 0, "INJECT after the double-bit injection");

  // the data done clears both data bits
  wr(AWL_REG_INJECT, AWL_INJECT_SINGLE_MASK | AWL_INJECT_DOUBLE_MASK);
  top->inj_data_done = 1;
  tick();
  clear_events();
  expect_reg(AWL_REG_INJECT, 0, "INJECT after a data injection with both bits set");

  // the application wins over a write in the same cycle
  wr(AWL_REG_INJECT, AWL_INJECT_PARITY_MASK);
  apb(true, AWL_REG_INJECT, AWL_INJECT_PARITY_MASK, 0xF, [] { top->inj_parity_done = 1; });
  expect_reg(AWL_REG_INJECT, 0, "INJECT after a write in the cycle of its application");
  check(!top->inj_parity, "parity injection level after its application");
}

void test_partition_commit() {
  reset(true);
  wr(AWL_REG_CTRL, AWL_SET(CTRL_STASH_MODE, 3u));
  check_eq(top->stash_mode, AWL_STASH_MODE_HINT, "o_stash_mode for the reserved value 3");
  check_eq(top->misroute_en, 0, "o_misroute_en cleared");
  expect_reg(AWL_REG_CTRL, AWL_SET(CTRL_STASH_MODE, 3u), "CTRL keeps the reserved value");
  wr(AWL_REG_CTRL, AWL_SET(CTRL_STASH_MODE, AWL_STASH_MODE_LLC) | AWL_CTRL_MISROUTE_EN_MASK);
  check_eq(top->stash_mode, AWL_STASH_MODE_LLC, "o_stash_mode LLC only");
  wr(AWL_REG_ARB_WEIGHT, 0x0F3Au);
  check(top->weight_rd == 0xA && top->weight_wb == 0x3 && top->weight_st == 0xF &&
            top->weight_mt == 0x0,
        "o_weight_* from ARB_WEIGHT");

  env.tbl_wr_cycles = 0;
  wr(AWL_REG_PART_SEL, 7);
  wr(AWL_REG_PART_MASK, 0x00F0u);
  wr(AWL_REG_PART_MIN, 5);
  wr(AWL_REG_PART_MAX, 100);
  wr(AWL_REG_PART_CFG, AWL_SET(PART_CFG_MODE, 3u) | AWL_PART_CFG_NO_ALLOC_MASK);
  expect_reg(AWL_REG_PART_LIVE_MASK(7), AWL_PART_LIVE_MASK_RESET, "live mask before the commit");
  check_eq(env.tbl_wr_cycles, 0, "table write before the commit");
  wr(AWL_REG_PART_COMMIT, 0);
  check_eq(env.tbl_wr_cycles, 0, "table write from a commit of zero");
  wr(AWL_REG_PART_COMMIT, AWL_PART_COMMIT_APPLY_MASK);
  // the commit shows in a read right behind it
  expect_reg(AWL_REG_PART_LIVE_MASK(7), 0x00F0u, "PART_LIVE_MASK[7]");
  check_eq(env.tbl_wr_cycles, 1, "table write cycles for one commit");
  check_eq(env.tbl_wr_idx, 7, "table write index");
  expect_reg(AWL_REG_PART_LIVE_MIN(7), 5, "PART_LIVE_MIN[7]");
  expect_reg(AWL_REG_PART_LIVE_MAX(7), 100, "PART_LIVE_MAX[7]");
  expect_reg(AWL_REG_PART_LIVE_CFG(7),
             AWL_SET(PART_CFG_MODE, AWL_PART_MODE_QUOTA) | AWL_PART_CFG_NO_ALLOC_MASK,
             "PART_LIVE_CFG[7] for the reserved mode 3");
  expect_reg(AWL_REG_PART_LIVE_MASK(6), AWL_PART_LIVE_MASK_RESET, "PART_LIVE_MASK[6]");
  expect_reg(AWL_REG_PART_LIVE_MASK(8), AWL_PART_LIVE_MASK_RESET, "PART_LIVE_MASK[8]");

  // occupancy read through the table port
  Commit fill;
  fill.occ_inc = true;
  fill.pid = 5;
  for (int i = 0; i < 3; i++) env.commit_q.push_back(fill);
  Commit replace = fill;
  replace.evict = true;
  replace.occ_dec = true;
  replace.pid = 9;
  replace.dec_pid = 5;
  env.commit_q.push_back(replace);
  while (!env.commit_q.empty()) tick();
  idle(2);
  expect_reg(AWL_REG_OCC(5), 2, "OCC[5]");
  expect_reg(AWL_REG_OCC(9), 1, "OCC[9]");
  expect_reg(AWL_REG_OCC(31), 0, "OCC[31]");
}

// Starts a command and checks every operation and the completion rule.
void run_maint(bool invalidate, bool by_pid, uint32_t pid, uint64_t lo_addr, uint64_t hi_addr,
               bool inject_wr_err, const char* label) {
  uint32_t total = env.sets * env.ways;
  env.issued.clear();
  env.mt_commits = 0;
  env.freed_at.clear();
  env.irq_rise = 0;
  wr(AWL_REG_IRQ_ENABLE, AWL_IRQ_MAINT_DONE_MASK);
  wr(AWL_REG_MAINT_LO_L, (uint32_t)lo_addr);
  wr(AWL_REG_MAINT_LO_H, (uint32_t)(lo_addr >> 32));
  wr(AWL_REG_MAINT_HI_L, (uint32_t)hi_addr);
  wr(AWL_REG_MAINT_HI_H, (uint32_t)(hi_addr >> 32));
  uint32_t cmd = AWL_MAINT_CMD_START_MASK | AWL_SET(MAINT_CMD_INVALIDATE, invalidate) |
                 AWL_SET(MAINT_CMD_BY_PID, by_pid) | AWL_SET(MAINT_CMD_PID, pid);
  uint64_t start = cycle;
  wr(AWL_REG_MAINT_CMD, cmd);
  check_eq(rd(AWL_REG_MAINT_STATUS), AWL_MAINT_STATUS_BUSY_MASK, std::string(label) + ": BUSY");
  check_eq(rd(AWL_REG_MAINT_CMD), cmd & ~AWL_MAINT_CMD_START_MASK,
           std::string(label) + ": MAINT_CMD");

  // a second command and new range registers while it runs
  wr_refused(AWL_REG_MAINT_CMD, AWL_MAINT_CMD_START_MASK | AWL_MAINT_CMD_INVALIDATE_MASK);
  check_eq(rd(AWL_REG_MAINT_CMD), cmd & ~AWL_MAINT_CMD_START_MASK,
           std::string(label) + ": MAINT_CMD after a refused start");
  wr(AWL_REG_MAINT_LO_L, 0xFFFFFFC0u);
  check_eq(top->maint_lo, lo_addr >> 6, std::string(label) + ": o_maint_lo");
  check_eq(top->maint_hi, hi_addr >> 6, std::string(label) + ": o_maint_hi");

  bool wr_err_sent = false;
  uint64_t limit = start + 40ull * total + 20000;
  while (cycle < limit) {
    if (inject_wr_err && !wr_err_sent && env.issued.size() > total / 2) {
      top->wr_err = 1;
      tick();
      clear_events();
      wr_err_sent = true;
      continue;
    }
    if (env.irq_rise != 0) break;
    tick();
  }
  check(env.irq_rise != 0, std::string(label) + ": command did not complete");
  check_eq(env.issued.size(), total, std::string(label) + ": operations issued");
  check_eq(env.mt_commits, total, std::string(label) + ": operations committed");
  for (size_t i = 0; i < env.issued.size() && i < total; i++) {
    const MaintOp& op = env.issued[i];
    bool ok = op.set == i / env.ways && op.way == i % env.ways &&
              op.opcode == (invalidate ? OP_INVALIDATE : OP_CLEAN) && op.by_pid == by_pid &&
              op.pid == pid;
    if (!ok) {
      check(false, std::string(label) + ": operation " + std::to_string(i) + " has set " +
                       std::to_string(op.set) + " way " + std::to_string(op.way));
      break;
    }
  }

  // completion after every entry occupied at the last commit has been freed, and soon after
  uint64_t last_free = env.last_commit_cycle + 1;
  for (uint32_t e = 0; e < env.wb_entries; e++) {
    if (!(env.busy_at_last_commit & (1u << e))) continue;
    auto it = env.freed_at.find(e);
    bool freed = it != env.freed_at.end() && it->second > env.last_commit_cycle;
    check(freed && it->second < env.irq_rise,
          std::string(label) + ": completion before write-back entry " + std::to_string(e) +
              " was freed");
    if (freed && it->second > last_free) last_free = it->second;
  }
  check(env.irq_rise > env.last_commit_cycle,
        std::string(label) + ": completion before the last commit");
  check(env.irq_rise <= last_free + 3, std::string(label) + ": completion " +
                                           std::to_string(env.irq_rise - last_free) +
                                           " cycles after the last entry was freed");
  uint32_t status = rd(AWL_REG_MAINT_STATUS);
  uint32_t expected =
      AWL_MAINT_STATUS_DONE_MASK | (inject_wr_err ? AWL_MAINT_STATUS_WR_ERR_MASK : 0);
  check_eq(status, expected, std::string(label) + ": MAINT_STATUS at completion");
  check_eq(rd(AWL_REG_IRQ_STATUS) & AWL_IRQ_MAINT_DONE_MASK, AWL_IRQ_MAINT_DONE_MASK,
           std::string(label) + ": IRQ_STATUS.MAINT_DONE");
  check(top->irq, std::string(label) + ": interrupt at completion");
  wr(AWL_REG_IRQ_STATUS, AWL_IRQ_ALL_MASK);
  wr(AWL_REG_IRQ_ENABLE, 0);
}

void test_maintenance() {
  reset(true);
  env.return_pct = 10;
  env.alloc_pct = 30;
  run_maint(false, false, 0, 0x123456789ABCull, 0xFFFFFFFFFFC0ull, false, "clean by range");

  // a start clears DONE and WR_ERR, and a clear written by software works between commands
  run_maint(true, true, 17, 0, 0, true, "invalidate by partition with a write error");
  wr(AWL_REG_MAINT_STATUS, AWL_MAINT_STATUS_WR_ERR_MASK);
  check_eq(rd(AWL_REG_MAINT_STATUS), AWL_MAINT_STATUS_DONE_MASK,
           "MAINT_STATUS after clearing WR_ERR");
  env.return_pct = 40;
  env.alloc_pct = 80;
  env.ready_pct = 30;
  run_maint(true, false, 3, 0x40ull, 0x7FFFFFFFFFC0ull, false, "invalidate by range, slow ingress");
  env.ready_pct = 70;
  env.return_pct = 10;
  env.alloc_pct = 30;

  // the entry taken by the last commit itself is waited for
  env.last_alloc = true;
  run_maint(false, true, 4, 0, 0, false, "clean whose last commit takes an entry");
  env.last_alloc = false;

  // an entry freed once and taken again by other traffic no longer holds the command
  env.background_pct = 20;
  env.max_free_delay = 60;
  run_maint(false, false, 0, 0, 0xFFFFFFFFFFC0ull, false, "clean under write-back traffic");
  run_maint(true, false, 0, 0, 0xFFFFFFFFFFC0ull, false, "invalidate under write-back traffic");
  env.background_pct = 0;
  env.max_free_delay = 150;
}

void test_maintenance_during_init() {
  reset(false);
  wr(AWL_REG_IRQ_ENABLE, AWL_IRQ_MAINT_DONE_MASK);
  wr(AWL_REG_MAINT_CMD, AWL_MAINT_CMD_START_MASK);
  check_eq(rd(AWL_REG_MAINT_STATUS), AWL_MAINT_STATUS_BUSY_MASK,
           "BUSY while held for the init walk");
  wr_refused(AWL_REG_MAINT_CMD, AWL_MAINT_CMD_START_MASK);
  for (int i = 0; i < 50; i++) {
    tick();
    check(!top->mt_valid, "maintenance operation issued during the init walk");
  }
  top->init_done = 1;
  env.issued.clear();
  env.mt_commits = 0;
  env.irq_rise = 0;
  uint64_t limit = cycle + 40ull * env.sets * env.ways + 20000;
  while (cycle < limit && env.irq_rise == 0) tick();
  check(env.irq_rise != 0, "held command did not complete");
  check_eq(env.issued.size(), env.sets * env.ways, "operations of the held command");
  check_eq(rd(AWL_REG_MAINT_STATUS), AWL_MAINT_STATUS_DONE_MASK,
           "MAINT_STATUS of the held command");
}

void test_reset_mid_command() {
  reset(true);
  wr(AWL_REG_MAINT_CMD, AWL_MAINT_CMD_START_MASK);
  idle(40);
  check(!env.issued.empty(), "no operation issued before the reset");
  reset(true);
  for (int i = 0; i < 20; i++) {
    tick();
    check(!top->mt_valid, "maintenance operation after a reset in mid-command");
  }
  // the first access after the reset starts a new command
  env.issued.clear();
  env.mt_commits = 0;
  env.irq_rise = 0;
  wr(AWL_REG_IRQ_ENABLE, AWL_IRQ_MAINT_DONE_MASK);
  wr(AWL_REG_MAINT_CMD, AWL_MAINT_CMD_START_MASK);
  uint64_t limit = cycle + 40ull * env.sets * env.ways + 20000;
  while (cycle < limit && env.irq_rise == 0) tick();
  check_eq(env.issued.size(), env.sets * env.ways, "operations of the command after the reset");
  check_eq(rd(AWL_REG_MAINT_STATUS), AWL_MAINT_STATUS_DONE_MASK, "MAINT_STATUS after the reset");
}

}  // namespace

int main(int argc, char** argv) {
  context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  top = std::make_unique<Vawl_cfg_harness>(context.get());
  const char* seed = context->commandArgsPlusMatch("seed=");
  if (seed && *seed) rng_state = (uint32_t)std::strtoul(seed + 6, nullptr, 10) | 1u;

  top->clk = 0;
  top->rst_n = 0;
  top->eval();
  env.sets = top->cfg_sets;
  env.ways = top->cfg_ways;
  env.wb_entries = top->cfg_wb_entries;
  std::printf("size: %u sets, %u ways, %u write-back entries, seed %u\n", env.sets, env.ways,
              env.wb_entries, rng_state);

  run_test("reset_values", test_reset_values);
  run_test("stalled_access_after_reset", test_stalled_access_after_reset);
  run_test("read_write_masks", test_read_write_masks);
  run_test("read_only", test_read_only);
  run_test("strobes", test_strobes);
  run_test("undecoded", test_undecoded);
  run_test("irq_and_w1c", test_irq_and_w1c);
  run_test("counters_and_logs", test_counters_and_logs);
  run_test("injection", test_injection);
  run_test("partition_commit", test_partition_commit);
  run_test("maintenance", test_maintenance);
  run_test("maintenance_during_init", test_maintenance_during_init);
  run_test("reset_mid_command", test_reset_mid_command);

#if VM_COVERAGE
  context->coveragep()->write();
#endif
  top->final();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
