// Prompt replicas of the closed-loop trials

#include "replica_setup.h"

#include "host_ops.h"

namespace tb {

const char *replica_name(PromptReplica replica) {
  switch (replica) {
    case PromptReplica::kBoc11:
      return "BOC(1,1)";
    case PromptReplica::kTm61:
      return "TM61";
    default:
      return "combination";
  }
}

CommonPlan reset_plan() {
  CommonPlan plan;
  cg::LockConfig &l = plan.lock;
  l.cn0_ms = 20;
  l.pli_shift = 4;
  l.pli_thresh = 0x4000;
  l.cn0_thresh = 30;

  cg::CtrlConfig &c = plan.ctrl;
  c.pull_qual = 50;
  c.pull_timeout = 2000;
  c.ovl_confirm = 8;
  c.ovl_errors = 2;
  c.loss_ms = 40;
  c.bump_thresh = 8;
  c.reacq_len = 4;
  c.reacq_dwell = 50;
  for (cg::ReacqEntry &entry : c.pattern) entry = {0, 0};
  return plan;
}

LoopPlan replica_plan(const Satellite &sat, PromptReplica replica, int track_ms, const PullInGains &pull_in) {
  const bool galileo = sat.kind == SignalKind::kGalileoE1;
  LoopPlan plan = loop_plan(sat.code_ms, track_ms, false, kTrackPllHz, kTrackDllHz, pull_in);
  const uint8_t code = replica == PromptReplica::kTm61 ? cg::kCodeTm61 : cg::kCodeDot;
  plan.tlp_mode = cg::tlp_mode(code, replica == PromptReplica::kCombined, cg::kCarrierPll, false, true, true);
  plan.channel.cn0_offset = cn0_offset(galileo, replica);
  return plan;
}

cg::Settings replica_settings(const Satellite &sat, PromptReplica replica, uint8_t tlp_mode) {
  cg::Settings settings = settings_for(sat);
  settings.off_ve = -32;
  settings.off_vl = 32;
  if (replica == PromptReplica::kCombined) {
    combined_weights(sat.kind == SignalKind::kGalileoE1, settings.rho, settings.beta);
    settings.off_e6 = settings.off_e;
    settings.off_l6 = settings.off_l;
  }
  settings.tlp_mode = tlp_mode;
  return settings;
}

void prepare_replica(Harness &h, int channel, const Satellite &sat, PromptReplica replica, const LoopPlan &plan) {
  load_code(h, channel, sat);
  h.check(write_settings(h, channel, replica_settings(sat, replica, plan.tlp_mode)), "channel %d: settings refused",
          channel);
  write_checked(h, loop_writes(channel, plan));
}

void write_checked(Harness &h, const std::vector<RegWrite> &writes) {
  for (const RegWrite &w : writes) h.check(h.write(w.first, w.second), "write 0x%05x refused", w.first);
}

}  // namespace tb
