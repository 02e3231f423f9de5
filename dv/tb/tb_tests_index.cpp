#include <cstdio>
#include <string>

#include "Vok_ofdm_rx__Dpi.h"
#include "svdpi.h"
#include "tb_bench.h"

namespace tb {

namespace {

// status against the model, whose sample index starts where the design's was deposited
const std::pair<uint32_t, const char *> kStatus[] = {
    {OK_RX_DETECT_COUNT, "DETECT_COUNT"},     {OK_RX_REJECT_COUNT, "REJECT_COUNT"}, {OK_RX_DONE_COUNT, "DONE_COUNT"},
    {OK_RX_ABORT_COUNT, "ABORT_COUNT"},       {OK_RX_COARSE_CFO, "COARSE_CFO"},     {OK_RX_FINE_CFO, "FINE_CFO"},
    {OK_RX_FIRST_PATH, "FIRST_PATH"},         {OK_RX_PEAK_INDEX, "PEAK_INDEX"},     {OK_RX_PEAK_MAGNITUDE, "PEAK_MAGNITUDE"},
    {OK_RX_SNR, "SNR"},                       {OK_RX_NOISE_VAR, "NOISE_VAR"},       {OK_RX_LAST_BURST, "LAST_BURST"},
    {OK_RX_ABORT_INFO, "ABORT_INFO"},         {OK_RX_BURST_SLIPS, "BURST_SLIPS"},   {OK_RX_LOOP_FREQ, "LOOP_FREQ"},
    {OK_RX_SLIP_LATE_COUNT, "SLIP_LATE_COUNT"}, {OK_RX_SLIP_EARLY_COUNT, "SLIP_EARLY_COUNT"},
};

void compare_status(Env &env, const std::string &label) {
#ifdef TB_MODEL
  for (const auto &reg : kStatus) {
    uint32_t got = env.apb.read(reg.first);
    uint32_t expected = env.model->apb_read(reg.first);
    char text[160];
    std::snprintf(text, sizeof(text), "%s: %s reads 0x%08x, reference model 0x%08x", label.c_str(), reg.second, got,
                  expected);
    env.check(got == expected, text);
  }
#else
  (void)env;
  (void)label;
#endif
}

// the front end's sample index deposited a few thousand samples before its wrap right after rst_n
int test_index_wrap(Env &env) {
  Bench bench(env);
  bench.spec.snr_db = env.plusarg_double("snr", 30.0);
  BurstMode mode = bench.base_mode();
  int count = static_cast<int>(env.plusarg("bursts", 2));
  uint32_t start_index = static_cast<uint32_t>(env.plusarg("index_start", 0x100000000ull - 6000));
  int gap = 2 * (mode.n() + mode.guard) + 1200;
  Traffic traffic;
  for (int b = 0; b < count; b++) {
    traffic.modes.push_back(mode);
    traffic.gaps.push_back(b == 0 ? 0 : gap);
  }
  traffic.tail = 4 * (mode.n() + mode.guard) + 2000;
  bench.build(traffic);

  env.hard_reset(8);
  std::string path = std::string(env.top->name()) + ".ok_ofdm_rx.u_frontend.u_tb_index_preset";
  svScope scope = svGetScopeFromName(path.c_str());
  env.check(scope != nullptr, "no scope " + path + " for the sample index deposit");
  if (!scope) return 0;
  svSetScope(scope);
  tb_preset_index(static_cast<int>(start_index));
#ifdef TB_MODEL
  env.model->preset_sample_index(start_index);
#endif
  env.check(env.apb.read(OK_RX_ID) == OK_RX_ID_RESET, "ID after reset");
  env.program_globals(bench.rx);
  env.program_bank(0, mode, bench.rx);
  if (env.has_plusarg("loops")) program_loops(env, 0, mode, loop_settings(env));
  env.commit(0);
  env.check(env.wait_bank_state(0, OK_RX_BANK_STATE_ACTIVE, 2000), "bank 0 never became ACTIVE");
  env.source.two_ant = mode.two_ant;
  env.source.attach(bench.stream.get());

  // the sample index of stream position p is start_index + p
  for (int b = 0; b < count; b++) {
    const PlacedBurst &placed = bench.bursts[b];
    uint32_t first = start_index + static_cast<uint32_t>(placed.start);
    uint32_t last = first + static_cast<uint32_t>(placed.burst.tx.size() - 1);
    uint32_t lts = start_index + static_cast<uint32_t>(placed.start + placed.burst.lts_start);
    std::printf("burst %d: samples 0x%08x to 0x%08x, LTS copy 1 at 0x%08x%s\n", b, first, last, lts,
                last < first ? ", across the wrap" : "");
  }

  int checked = 0;
  for (int b = 0; b < count; b++) {
    const PlacedBurst &placed = bench.bursts[b];
    if (!wait_until_left(env, bench, b, gap)) continue;
    compare_status(env, "after burst " + std::to_string(b));

    // the first path lies on one of the channel's taps after the start of copy 1
    uint32_t first_path = bench.read(OK_RX_FIRST_PATH);
    uint32_t lts = start_index + static_cast<uint32_t>(placed.start + placed.burst.lts_start);
    int32_t offset = static_cast<int32_t>(first_path - lts);
    int taps = std::min(bench.spec.taps, mode.guard + 1);
    char text[160];
    std::snprintf(text, sizeof(text), "burst %d: FIRST_PATH 0x%08x, %d samples after copy 1 at 0x%08x (taps %d)", b,
                  first_path, offset, lts, taps);
    std::printf("%s\n", text);
    env.check(offset >= 0 && offset < taps, text);
    checked++;
  }
  while (!env.source.done()) env.tick();
  env.run(4000);
  bench.check_all_received(ber_limit_for(mode.constellation));
  uint32_t slips = bench.read(OK_RX_BURST_SLIPS);
  env.measures.push_back("index_wrap_last_burst_slips_late " +
                         std::to_string(field(slips, OK_RX_BURST_SLIPS_LATE_MASK, OK_RX_BURST_SLIPS_LATE_SHIFT)));
  env.measures.push_back("index_wrap_last_burst_slips_early " +
                         std::to_string(field(slips, OK_RX_BURST_SLIPS_EARLY_MASK, OK_RX_BURST_SLIPS_EARLY_SHIFT)));
  if (env.has_plusarg("loops") && bench.spec.sco_ppm != 0.0) {
    env.check(slips != 0, "no slips in a run with a sampling-clock offset and the timing loop on");
  }
  env.check(checked == count, "status checked after " + std::to_string(checked) + " of " + std::to_string(count) +
                                  " bursts");
  env.measures.push_back("index_wrap_bursts_checked " + std::to_string(checked));
  return 0;
}

const bool registered = [] {
  extra_tests()["index_wrap"] = test_index_wrap;
  return true;
}();

}  // namespace

}  // namespace tb
