#include <cstdio>
#include <functional>
#include <map>
#include <string>

#include "tb_bench.h"

namespace tb {

namespace {

// model IRQ_STATUS without INPUT_ERROR, which the model cannot see
uint32_t model_irq_status(Env &env) {
#ifdef TB_MODEL
  if (env.model && !env.scoreboard.allow_model_resync) {
    return env.model->apb_read(OK_RX_IRQ_STATUS) & ~OK_RX_IRQ_INPUT_ERROR;
  }
#endif
  (void)env;
  return ~0u;
}

void check_irq_pin(Env &env, const std::string &label) {
  uint32_t status = env.apb.read(OK_RX_IRQ_STATUS);
  uint32_t enable = env.apb.read(OK_RX_IRQ_ENABLE);
  uint32_t masked = env.apb.read(OK_RX_IRQ_MASKED);
  env.run(2);
  bool expected = (status & enable) != 0;
  char text[160];
  std::snprintf(text, sizeof(text), "%s: irq %u, IRQ_MASKED 0x%02x with IRQ_STATUS 0x%02x and IRQ_ENABLE 0x%02x",
                label.c_str(), env.top->irq, masked, status, enable);
  env.check(env.top->irq == expected && masked == (status & enable), text);
}

// the event has set exactly its own bits: enable, mask, clear the others, then clear it
void check_source(Env &env, uint32_t bit, const std::string &name, uint32_t also = 0) {
  uint32_t status = env.apb.read(OK_RX_IRQ_STATUS);
  char text[160];
  std::snprintf(text, sizeof(text), "%s: IRQ_STATUS 0x%02x, expected only 0x%02x", name.c_str(), status, bit | also);
  env.check(status == (bit | also), text);
  uint32_t model = model_irq_status(env);
  if (model != ~0u) {
    std::snprintf(text, sizeof(text), "%s: IRQ_STATUS 0x%02x, reference model 0x%02x (INPUT_ERROR masked)",
                  name.c_str(), status, model);
    env.check((status & ~OK_RX_IRQ_INPUT_ERROR) == model, text);
  }

  env.apb.write(OK_RX_IRQ_ENABLE, 0);
  check_irq_pin(env, name + " disabled");
  env.apb.write(OK_RX_IRQ_ENABLE, bit);
  check_irq_pin(env, name + " enabled alone");
  env.check(env.top->irq == 1, name + ": irq low with its source enabled");
  env.apb.write(OK_RX_IRQ_ENABLE, OK_RX_IRQ_ALL & ~(bit | also));
  check_irq_pin(env, name + " masked");
  env.check(env.top->irq == 0, name + ": irq high with its source masked");

  env.apb.write(OK_RX_IRQ_ENABLE, OK_RX_IRQ_ALL);
  env.apb.write(OK_RX_IRQ_STATUS, OK_RX_IRQ_ALL & ~bit);
  env.check(env.apb.read(OK_RX_IRQ_STATUS) == bit, name + ": cleared by a write to the other bits");
  check_irq_pin(env, name + " after clearing the others");
  env.apb.write(OK_RX_IRQ_STATUS, bit);
  env.check(env.apb.read(OK_RX_IRQ_STATUS) == 0, name + ": not cleared by its own write-one");
  check_irq_pin(env, name + " cleared");
  env.check(env.top->irq == 0, name + ": irq high after the clear");
  env.measures.push_back("irq_source_checked " + name);
}

void start_commit(Env &env, int bank) {
  env.apb.write(OK_RX_COMMIT, OK_RX_FIELD_PUT(OK_RX_COMMIT_BANK, bank));
  for (int i = 0; i < 200; i++) {
    if (!(env.apb.read(OK_RX_BANK_STATUS) & OK_RX_BANK_STATUS_COMMIT_BUSY_MASK)) break;
  }
}

// every interrupt source in turn, each raised alone by its own event
int test_irq(Env &env) {
  Bench bench(env);
  bench.spec.snr_db = 35.0;
  BurstMode mode = bench.base_mode();
  mode.nsym = static_cast<int>(env.plusarg("nsym", 40));
  Traffic traffic = repeat_traffic(mode, 3, 6000, 6000, bench.rng);
  traffic.lead = 6000;
  traffic.gaps[2] = 12000;
  bench.build(traffic);
  bench.start(mode);
  env.apb.write(OK_RX_IRQ_STATUS, OK_RX_IRQ_ALL);
  env.check(env.apb.read(OK_RX_IRQ_STATUS) == 0, "IRQ_STATUS not empty after clearing everything");
  check_irq_pin(env, "start");

  // lone strobes in the noise before the first burst
  env.source.error_rate = 1.0;
  env.run(40);
  env.source.error_rate = 0.0;
  env.run(8);
  env.check(env.source.errors_injected > 0, "no input error injected");
  check_source(env, OK_RX_IRQ_INPUT_ERROR, "INPUT_ERROR");

  // a commit of a bank with only LOG2N = 5 written
  env.apb.write(OK_RX_BANK1_BASE + OK_RX_BANK_MODE, OK_RX_FIELD_PUT(OK_RX_BANK_MODE_LOG2N, 5));
  start_commit(env, 1);
  uint32_t cfg_error = env.apb.read(OK_RX_CFG_ERROR);
  env.check((cfg_error & OK_RX_RULE_LOG2N) && (cfg_error & OK_RX_CFG_ERROR_BANK_MASK),
            "CFG_ERROR 0x" + std::to_string(cfg_error) + " lacks LOG2N or bank 1");
#ifdef TB_MODEL
  env.check(cfg_error == env.model->apb_read(OK_RX_CFG_ERROR),
            "CFG_ERROR " + std::to_string(cfg_error) + ", model " + std::to_string(env.model->apb_read(OK_RX_CFG_ERROR)));
#endif
  check_source(env, OK_RX_IRQ_COMMIT_REFUSED, "COMMIT_REFUSED");

  // bank 1 with an LTS quality no burst reaches, applied at once on an idle detector
  RxConfig strict = bench.rx;
  strict.peak_quality = 0xFFFF;
  env.program_bank(1, mode, strict);
  start_commit(env, 1);
  check_source(env, OK_RX_IRQ_COMMIT_APPLIED, "COMMIT_APPLIED");

  const PlacedBurst &first = bench.bursts[0];
  env.run_until_position(first.start + first.burst.tx.size() + 400);
  env.check(env.apb.read(OK_RX_REJECT_COUNT) >= 1, "burst 0 not rejected");
  check_source(env, OK_RX_IRQ_BURST_REJECTED, "BURST_REJECTED");

  env.program_bank(0, mode, bench.rx);
  start_commit(env, 0);
  env.check(env.wait_bank_state(0, OK_RX_BANK_STATE_ACTIVE, 2000), "bank 0 not ACTIVE again");
  env.apb.write(OK_RX_IRQ_STATUS, OK_RX_IRQ_COMMIT_APPLIED);

  auto &results = env.scoreboard.results;
  const PlacedBurst &second = bench.bursts[1];
  env.run_until_position(second.start + second.burst.tx.size());
  wait_for(env, [&] { return !results.empty() && results.back().last_seen; }, 200000);
  env.run(40);
  check_source(env, OK_RX_IRQ_BURST_DONE, "BURST_DONE");
  compare_burst_status(env, "after burst 1");

  // hold the stream until the ring overruns inside burst 2
  env.scoreboard.allow_model_resync = true;
  const PlacedBurst &third = bench.bursts[2];
  env.run_until_position(third.start + third.burst.symbol_end[1]);
  env.sink.set_policy(Backpressure::kHold);
  env.run(static_cast<uint64_t>(env.plusarg("hold", 30000)));
  env.sink.set_policy(Backpressure::kNone);
  while (!env.source.done()) env.tick();
  env.run(6000);
  env.check(env.apb.read(OK_RX_ABORT_COUNT) == 1, "ABORT_COUNT not 1");
  env.check(env.apb.read(OK_RX_OVERRUN_COUNT) == 1, "OVERRUN_COUNT not 1");

  // an overrun raises OVERRUN at the decision and BURST_ABORTED at the end marker
  check_source(env, OK_RX_IRQ_OVERRUN, "OVERRUN", OK_RX_IRQ_BURST_ABORTED);
  env.check(env.apb.read(OK_RX_IRQ_STATUS) == 0, "BURST_ABORTED left after clearing");
  env.apb.write(OK_RX_IRQ_ENABLE, OK_RX_IRQ_BURST_ABORTED);
  check_irq_pin(env, "BURST_ABORTED cleared");

  // counters hold until COUNTER_CLEAR, which clears them all
  uint32_t detections = env.apb.read(OK_RX_DETECT_COUNT);
  env.check(detections == env.apb.read(OK_RX_DETECT_COUNT), "DETECT_COUNT changed by a read");
  env.apb.write(OK_RX_CTRL, OK_RX_CTRL_COUNTER_CLEAR_MASK);
  static const uint32_t counters[] = {OK_RX_DETECT_COUNT, OK_RX_REJECT_COUNT, OK_RX_DONE_COUNT,
                                      OK_RX_ABORT_COUNT,  OK_RX_INPUT_ERROR_COUNT, OK_RX_OVERRUN_COUNT};
  for (uint32_t address : counters) {
    char text[80];
    std::snprintf(text, sizeof(text), "counter at 0x%03x not cleared by COUNTER_CLEAR", address);
    env.check(env.apb.read(address) == 0, text);
  }
  env.check(env.apb.read(OK_RX_CTRL) == 0, "CTRL reads COUNTER_CLEAR back");
  return 0;
}

}  // namespace

void add_regs_tests(std::map<std::string, std::function<int(Env &)>> &tests) { tests["irq"] = test_irq; }

}  // namespace tb
