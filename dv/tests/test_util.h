// Shared steps of the top-level tests

#pragma once

#include <cstdint>

#include "harness.h"
#include "host_ops.h"

namespace tb {

constexpr uint64_t kSamplesPerMs = 40920;

// Satellites with seeded dynamics
int add_galileo(Harness &h, double cn0 = 50.0, int overlay_len = 25);
int add_l1c(Harness &h, double cn0 = 50.0, int overlay_len = 64);

// Move a satellite so that its prompt is on a given chip of its code at a
// given strobe index; only samples not yet driven change
void place_at_chip(Harness &h, int sat, uint64_t sample, double chip);

// Samples ahead of the model's slot state: the next dump, and the first
// sample at or after not_before whose prompt sits on a given chip. Both
// assume that no command or update is pending on the channel.
uint64_t next_dump_sample(Harness &h, int channel, uint64_t not_before = 0);
uint64_t sample_at_chip(Harness &h, int channel, uint32_t chip, uint64_t not_before);

// Sample of the last dump compared on a channel
uint64_t last_dump_sample(Harness &h, int channel);

// Read the status, flags, frequencies and active set of a channel
void read_channel_state(Harness &h, int channel);

}  // namespace tb
