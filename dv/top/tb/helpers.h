// =============================================================================
// helpers.h : operand placement and independent result checks
// =============================================================================

#pragma once

#include "bench.h"

namespace tb {

void boot(Bench& bench);
void boot_with_curve(Bench& bench, const lzp::Curve& curve, int entry = 0);

uint64_t place_point(Bench& bench, const lzp::Curve& curve, const lzp::Point& point, bool big, int misalign);
uint64_t place_scalar(Bench& bench, const lzp::Curve& curve, const Bn& scalar, bool big, int misalign);
uint64_t place_bytes(Bench& bench, const std::vector<uint8_t>& bytes, int misalign);

Bn random_scalar(Bench& bench, const Bn& limit);        // 1 .. limit-1
Bn random_bytes_scalar(Bench& bench, int bytes);        // any value of that width
lzp::Point subgroup_point(Bench& bench, const lzp::Curve& curve);
lzp::Point group_point(Bench& bench, const lzp::Curve& curve);  // h*P != O, maybe outside the subgroup
lzp::Point small_order_point(const lzp::Curve& curve, int order, uint64_t seed);

lzp::Descriptor point_mul(int entry, uint64_t point, uint64_t scalar, uint64_t out, uint8_t flags, int slot = 0);
lzp::Descriptor ecdh(int entry, uint64_t peer, uint64_t out, uint8_t flags, int slot);

// engine output against OpenSSL
void check_point_mul(Bench& bench, const lzp::Curve& curve, const JobResult& result, const Bn& scalar,
                     const lzp::Point& point, uint64_t out, bool out_big);
void check_ecdh(Bench& bench, const lzp::Curve& curve, const JobResult& result, const Bn& key,
                const lzp::Point& peer, bool cofactor, uint64_t out, bool out_big);

}  // namespace tb
