// Record ring checker

#include "rec_check.h"

#include <algorithm>
#include <cstdio>
#include <string>

#include "regmap.h"

namespace tb {

namespace {

constexpr uint64_t kAddrMask = (1ull << 40) - 1;
constexpr uint64_t kWaitLimit = 40000;  // cycles a rebuilt record may wait for the model

uint64_t field64(const std::vector<uint8_t> &bytes, size_t at) {
  uint64_t value = 0;
  for (size_t n = 8; n-- > 0;) value = (value << 8) | bytes[at + n];
  return value;
}

const char *kind_name(uint8_t kind) {
  switch (kind) {
    case cg::kKindMeas:
      return "measurement";
    case cg::kKindDump:
      return "dump";
    case cg::kKindEvent:
      return "event";
    case cg::kKindAcq:
      return "acquisition";
    default:
      return "unknown";
  }
}

}  // namespace

RecordChecker::RecordChecker(Harness &h) : h_(h) {
  h_.memory().set_listener([this](const AxiBurst &burst) { on_burst(burst); });
  h_.set_dump_tap([this](const cg::DumpRecord &dump, const Harness::DumpExtra &extra) {
    const uint8_t loop_byte = static_cast<uint8_t>((extra.state & 15) | (extra.overlay_bit << 4));
    probe_.push_back(StreamDump{dump.channel, dump.sample, loop_byte});
  });
}

RecordChecker::~RecordChecker() {
  summary();
  h_.memory().set_listener(nullptr);
  h_.set_dump_tap(nullptr);
}

bool RecordChecker::setup_ring(int ring, uint64_t base, uint32_t size, uint32_t threshold) {
  const uint32_t block = reg::kRingBase + reg::kRingStride * static_cast<uint32_t>(ring);
  bool okay = h_.write(block + reg::kRingBaseLo, static_cast<uint32_t>(base));
  okay &= h_.write(block + reg::kRingBaseHi, static_cast<uint32_t>(base >> 32));
  okay &= h_.write(block + reg::kRingSize, size);
  okay &= h_.write(block + reg::kRingThreshold, threshold);
  okay &= h_.write(block + reg::kRingCtrl, 1);
  mirror_ring(ring, base, size);
  return okay;
}

void RecordChecker::mirror_ring(int ring, uint64_t base, uint32_t size) {
  Ring &r = rings_[ring];
  r.base = base & ~63ull;
  r.size = size;
  r.next = r.write = r.consumed_to = r.moves_base = 0;
  r.history.clear();
  r.moves.clear();
  r.stopped = false;
  r.open = false;
  h_.memory().allow(r.base, r.base + 64ull * size);
}

void RecordChecker::restarted(int ring) {
  Ring &r = rings_[ring];
  r.stopped = false;
  r.next = r.write;
}

void RecordChecker::core_reset() {
  for (Ring &r : rings_) {
    r = Ring{};
  }
  probe_.clear();
  h_.memory().clear_windows();
}

int RecordChecker::ring_of(uint64_t addr) const {
  for (int n = 0; n < cg::kNumRings; ++n) {
    const Ring &r = rings_[n];
    if (r.size > 0 && addr >= r.base && addr < r.base + 64ull * r.size) return n;
  }
  return -1;
}

// Rebuild records burst by burst, in response order

void RecordChecker::on_burst(const AxiBurst &burst) {
  last_burst_cycle_ = burst.b_cycle;
  const int n = ring_of(burst.addr);
  if (n < 0) {
    h_.error("burst to 0x%010llx lies in no ring", static_cast<unsigned long long>(burst.addr));
    return;
  }
  Ring &r = rings_[n];
  h_.check(burst.id == 0, "ring %d: burst with awid %u", n, burst.id);
  for (uint32_t strb : burst.strb) h_.check(strb == 0xFF, "ring %d: wstrb 0x%02x", n, strb);

  // A record starts at the unit after the previous one
  if (!r.open) {
    const uint64_t start = (r.base + 64ull * r.next) & kAddrMask;
    h_.check(burst.addr == start, "ring %d: record starts at 0x%010llx, expected unit %u at 0x%010llx", n,
             static_cast<unsigned long long>(burst.addr), r.next, static_cast<unsigned long long>(start));
    r.building = Rebuilt{};
    r.building.ring = n;
    r.building.unit = static_cast<uint32_t>((burst.addr - r.base) / 64);
    const uint32_t units = static_cast<uint32_t>((burst.data[0] >> 8) & 0xFF);
    const bool known = units == cg::kMeasUnits || units == cg::kDumpUnits || units == cg::kEventUnits;
    h_.check(known, "ring %d: record header with length %u", n, units);
    r.building.units = known ? units : (burst.len + 1) / 8;
    r.open = true;
  }

  // Burst length follows from the unit and the units left
  Rebuilt &record = r.building;
  const uint32_t collected = static_cast<uint32_t>(record.bytes.size() / 64);
  const uint32_t unit = (record.unit + collected) % r.size;
  const uint64_t addr = (r.base + 64ull * unit) & kAddrMask;
  const uint32_t left = record.units - collected;
  const bool two = left >= 2 && unit != r.size - 1 && ((addr >> 6) & 63) != 63;
  h_.check(burst.addr == addr, "ring %d: burst at 0x%010llx inside a record, expected 0x%010llx", n,
           static_cast<unsigned long long>(burst.addr), static_cast<unsigned long long>(addr));
  h_.check(burst.len == (two ? 15u : 7u), "ring %d: burst of %u beats at unit %u with %u units left, expected %u", n,
           burst.len + 1, unit, left, two ? 16 : 8);
  for (uint64_t word : burst.data) {
    for (int lane = 0; lane < 8; ++lane) record.bytes.push_back(static_cast<uint8_t>(word >> (8 * lane)));
  }

  // An error response stops the ring
  if (burst.resp != kAxiOkay) {
    record.okay = false;
    if (!r.stopped) {
      r.stopped = true;
      h_.post_model_event([n](cg::Model &model) { model.rec().ring_error(n); });
    }
  }
  if (record.bytes.size() < 64ull * record.units) return;

  // Whole record: WRITE passes it only if every response was OKAY
  record.bytes.resize(64ull * record.units);
  record.done_cycle = burst.b_cycle;
  r.next = (record.unit + record.units) % r.size;
  const bool okay = record.okay;
  h_.post_model_event([n, okay](cg::Model &model) { model.rec().record_done(n, okay); });
  if (okay && !r.stopped) {
    r.write = r.next;
    ++r.written;
    r.history.emplace_back(burst.b_cycle, r.write);
    if (r.history.size() > 64) r.history.pop_front();
    r.moves.emplace_back(burst.b_cycle, r.write);
    if (r.moves.size() > 256) {
      r.moves_base = r.moves.front().second;
      r.moves.pop_front();
    }

    // The bytes landed at the record's units
    size_t wrong = 0;
    for (uint32_t u = 0; u < record.units; ++u) {
      const uint64_t at = (r.base + 64ull * ((record.unit + u) % r.size)) & kAddrMask;
      const std::vector<uint8_t> stored = h_.memory().bytes(at, 64);
      wrong += !std::equal(stored.begin(), stored.end(), record.bytes.begin() + 64 * u);
    }
    h_.check(wrong == 0, "ring %d: %zu units of the record at unit %u differ in memory", n, wrong, record.unit);
  } else {
    ++r.failed;
  }
  r.waiting.push_back(std::move(record));
  r.open = false;
}

// Pair rebuilt records with the model

bool RecordChecker::poll() {
  bool idle = true;
  for (Ring &r : rings_) {
    while (!r.waiting.empty()) {
      Rebuilt &record = r.waiting.front();
      if (!match(record)) {
        if (h_.cycle() > record.done_cycle + kWaitLimit) {
          h_.error("ring %d: %s record at unit %u (seq %u) was never offered by the model", record.ring,
                   kind_name(record.bytes[0]), record.unit, record.bytes[2] | (record.bytes[3] << 8));
          r.waiting.pop_front();
          continue;
        }
        idle = false;
        break;
      }
      r.waiting.pop_front();
    }
    idle &= !r.open;
  }
  return idle;
}

bool RecordChecker::match(Rebuilt &record) {
  const int n = record.ring;
  Ring &r = rings_[n];
  auto &offered = h_.model().rec().offered(n);
  const uint8_t kind = record.bytes[0];
  const uint8_t source = record.bytes[4];
  const uint64_t sample = field64(record.bytes, 8);

  // Find the same record among those offered
  size_t index = offered.size();
  for (size_t k = 0; k < offered.size(); ++k) {
    const cg::RingRecord &o = offered[k];
    if (o.kind != kind || o.sample != sample) continue;
    if (kind != cg::kKindMeas && o.source != source) continue;
    index = k;
    break;
  }
  if (index == offered.size()) return false;

  // Older records of the same stream were lost before the ring or dropped
  for (size_t k = 0; k < index;) {
    const cg::RingRecord &o = offered[k];
    const bool same_stream = o.kind == kind && (kind != cg::kKindEvent || o.source == source);
    if (!same_stream) {
      ++k;
      continue;
    }
    if (o.dropped) {
      ++r.model_drops;
    } else {
      ++r.skipped;
      h_.check(allow_source_skips, "ring %d: %s record of sample %llu (source %u) was never written", n,
               kind_name(o.kind), static_cast<unsigned long long>(o.sample), o.source);
    }
    offered.erase(offered.begin() + static_cast<std::ptrdiff_t>(k));
    --index;
  }

  // Dump records keep the order of the dump stream
  if (kind == cg::kKindDump) {
    auto hit = std::find_if(probe_.begin(), probe_.end(),
                            [&](const StreamDump &d) { return d.channel == source && d.sample == sample; });
    if (hit == probe_.end()) {
      h_.error("ring 1: dump record of channel %u, sample %llu out of dump stream order", source,
               static_cast<unsigned long long>(sample));
    } else {
      // Tell a wrong state or overlay bit on the dump stream from one the writer packed
      const uint8_t modelled = offered[index].bytes[7];
      h_.check(hit->loop_byte == modelled,
               "channel %u dump of sample %llu: the dump stream carries state %u, overlay_bit %u; model %u, %u",
               source, static_cast<unsigned long long>(sample), hit->loop_byte & 15, hit->loop_byte >> 4,
               modelled & 15, modelled >> 4);
      probe_.erase(probe_.begin(), hit + 1);
    }
  }

  ++kinds_[n][std::min<uint8_t>(kind, 4)];
  compare(record, offered[index]);
  offered.erase(offered.begin() + static_cast<std::ptrdiff_t>(index));

  return true;
}

void RecordChecker::compare(const Rebuilt &record, const cg::RingRecord &expected) {
  const int n = record.ring;
  Ring &r = rings_[n];
  const uint16_t seq = static_cast<uint16_t>(record.bytes[2] | (record.bytes[3] << 8));
  if (r.have_seq) r.gaps += static_cast<uint16_t>(seq - r.last_seq - 1);
  r.have_seq = true;
  r.last_seq = seq;

  h_.check(!expected.dropped, "ring %d: %s record of sample %llu written, the model dropped it", n,
           kind_name(expected.kind), static_cast<unsigned long long>(expected.sample));
  if (exact_seq) {
    h_.check(seq == expected.seq, "ring %d: %s record of sample %llu has seq %u, model %u", n, kind_name(expected.kind),
             static_cast<unsigned long long>(expected.sample), seq, expected.seq);
    h_.check(expected.dropped || record.unit == expected.unit, "ring %d: record at unit %u, model %u", n, record.unit,
             expected.unit);
  }

  // Every byte but the sequence number
  std::string diff;
  int shown = 0;
  for (size_t k = 0; k < expected.bytes.size(); ++k) {
    if (k == 2 || k == 3 || record.bytes[k] == expected.bytes[k]) continue;
    if (shown++ < 8) {
      char text[48];
      std::snprintf(text, sizeof text, " [%zu] %02x/%02x", k, record.bytes[k], expected.bytes[k]);
      diff += text;
    }
  }
  h_.check(shown == 0, "ring %d: %s record of sample %llu (source %u) differs in %d bytes (design/model):%s", n,
           kind_name(expected.kind), static_cast<unsigned long long>(expected.sample), expected.source, shown,
           diff.c_str());
}

// Pacing and pointers

void RecordChecker::drain(uint64_t max_cycles) {
  const uint64_t start = h_.cycle();
  const uint64_t limit = start + max_cycles;
  while (true) {
    h_.run_cycles(32);
    h_.sync_model();
    bool waiting = !poll() || h_.marks_held();
    for (int n = 0; n < cg::kNumRings; ++n) {
      for (const cg::RingRecord &o : h_.model().rec().offered(n)) waiting |= !o.dropped;
    }
    if (!waiting) return;

    // Records lost before the ring never show; count them once the port is quiet
    const uint64_t since = std::max(last_burst_cycle_, start);
    const bool quiet = poll() && h_.memory().idle() && h_.cycle() > since + 20000;
    if (quiet && allow_source_skips) {
      for (int n = 0; n < cg::kNumRings; ++n) {
        auto &offered = h_.model().rec().offered(n);
        for (const cg::RingRecord &o : offered) rings_[n].skipped += !o.dropped;
        offered.clear();
      }
      return;
    }
    if (h_.cycle() > limit) {
      for (int n = 0; n < cg::kNumRings; ++n) {
        for (const cg::RingRecord &o : h_.model().rec().offered(n)) {
          if (!o.dropped) {
            h_.error("ring %d: %s record of sample %llu (source %u) not written", n, kind_name(o.kind),
                     static_cast<unsigned long long>(o.sample), o.source);
          }
        }
      }
      throw TestAbort("records still outstanding");
    }
  }
}

// READ never passes a WRITE the design may not have moved yet
void RecordChecker::summary() {
  for (int n = 0; n < cg::kNumRings; ++n) {
    h_.info("ring %d: %llu measurement, %llu dump, %llu event and %llu acquisition records matched, %llu failed, "
            "%llu dropped",
            n, static_cast<unsigned long long>(kinds_[n][cg::kKindMeas]),
            static_cast<unsigned long long>(kinds_[n][cg::kKindDump]),
            static_cast<unsigned long long>(kinds_[n][cg::kKindEvent]),
            static_cast<unsigned long long>(kinds_[n][cg::kKindAcq]), static_cast<unsigned long long>(rings_[n].failed),
            static_cast<unsigned long long>(rings_[n].gaps));
  }
  if (watches_judged_ > 0) h_.info("%llu WRITE reads judged during traffic", static_cast<unsigned long long>(watches_judged_));
}

void RecordChecker::consume(int ring) {
  const Ring &r = rings_[ring];
  uint32_t read = r.consumed_to;
  for (const auto &[cycle, write] : r.history) {
    if (cycle + 8 <= h_.cycle()) read = write;
  }
  if (read == r.consumed_to || r.size == 0) return;
  rings_[ring].consumed_to = read;
  const uint32_t block = reg::kRingBase + reg::kRingStride * static_cast<uint32_t>(ring);
  h_.check(h_.write(block + reg::kRingRead, read), "ring %d: READ %u refused", ring, read);
}

void RecordChecker::watch_pointer(int ring) {
  watches_.emplace_back(ring, h_.post_read(reg::kRingBase + reg::kRingStride * static_cast<uint32_t>(ring) + reg::kRingWrite));
}

// WRITE moves within two cycles of a record's last response. A read answered
// in cycle t must show every record answered six or more cycles earlier, which
// leaves room for the register read path, and may show one answered since.
void RecordChecker::judge_watches() {
  constexpr uint64_t kSettle = 6;
  while (!watches_.empty() && watches_.front().second->done) {
    const auto [ring, access] = watches_.front();
    watches_.pop_front();
    if (access->aborted) continue;
    const Ring &r = rings_[ring];
    const uint64_t t = access->response_cycle;
    uint32_t settled = r.moves_base;
    for (const auto &[cycle, write] : r.moves) {
      if (cycle + kSettle <= t) settled = write;
    }
    bool legal = access->rdata == settled;
    for (const auto &[cycle, write] : r.moves) {
      if (cycle + kSettle > t && cycle < t) legal |= access->rdata == write;
    }
    h_.check(legal, "ring %d: WRITE read %u in cycle %llu, the records answered by then end at %u", ring, access->rdata,
             static_cast<unsigned long long>(t), settled);
    ++watches_judged_;
  }
}

void RecordChecker::check_pointer(int ring) {
  const uint32_t block = reg::kRingBase + reg::kRingStride * static_cast<uint32_t>(ring);
  const uint32_t write = h_.read(block + reg::kRingWrite);
  h_.check(write == rings_[ring].write, "ring %d: WRITE %u, expected %u after %llu records", ring, write,
           rings_[ring].write, static_cast<unsigned long long>(rings_[ring].written));
}

}  // namespace tb
