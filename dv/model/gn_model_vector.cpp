// ============================================================================
// gn_model_vector.cpp : VECTOR command in the engine model
// ============================================================================

#include <algorithm>

#include "gn_fp.h"
#include "gn_model.h"
#include "gn_vector.h"

namespace gn {

namespace {

constexpr uint64_t kBeat        = 64;
constexpr uint64_t kUnitElems   = 2048;
constexpr uint64_t kAddressSpan = 1ull << 32;

Range beats_of(uint64_t begin, uint64_t end) {
  return Range{begin / kBeat * kBeat, round_up(end, kBeat)};
}

bool uses_params(const VectorBody& body) {
  return body.op == VecOp::kRmsNorm || body.op == VecOp::kLayerNorm ||
         ((body.op == VecOp::kDequant || body.op == VecOp::kRequant) && body.chan_en);
}

// rows per unit of a row operator (section 9.2.7)
uint32_t unit_rows(const VectorBody& body) {
  const uint64_t row   = round_up(uint64_t{body.cols} * vec_in_size(body.in_fmt), kBeat);
  const bool     state = body.op == VecOp::kSoftmaxBlock;
  uint32_t       rows  = 16;
  while (rows > 1 && rows * row + (state ? kBeat * ceil_div(rows, 4) : 0) > 32768) {
    rows /= 2;
  }
  return rows;
}

}  // namespace

VectorRegions vector_regions(const VectorBody& body, const SparseMemory& memory) {
  VectorRegions regions;
  const uint64_t cols = body.cols;
  const uint64_t rows = body.rows;

  // parameters, loaded once
  if (uses_params(body)) {
    regions.reads.push_back(beats_of(body.p_addr, body.p_addr + 4 * cols));
  }
  if (body.op == VecOp::kLayerNorm) {
    regions.reads.push_back(beats_of(body.b_addr, body.b_addr + 4 * cols));
  }
  if (body.len_en && body.op != VecOp::kRotary) {
    regions.reads.push_back(beats_of(body.len_addr, body.len_addr + 4 * rows));
  }
  if (body.op == VecOp::kRotary) {
    regions.reads.push_back(beats_of(body.aux_addr, body.aux_addr + 4 * rows));
  }

  // Sources of every row, whatever its valid length. ROTARY reads X per unit
  // of whole heads, so a beat that two units share is read twice.
  const bool     second = body.op == VecOp::kAdd || body.op == VecOp::kMul;
  const uint64_t isize  = vec_in_size(body.in_fmt);
  const uint64_t span   = body.op == VecOp::kRotary && body.head_dim != 0
                              ? kUnitElems / body.head_dim * body.head_dim
                              : cols;
  for (uint64_t row = 0; row < rows; ++row) {
    const uint64_t x = body.x_addr + row * body.x_stride;
    for (uint64_t first = 0; first < cols; first += span) {
      regions.reads.push_back(beats_of(x + first * isize, x + std::min(cols, first + span) * isize));
    }
    if (second) {
      const uint64_t x2 = body.x2_addr + row * body.x2_stride;
      regions.reads.push_back(beats_of(x2, x2 + cols * vec_in_size(body.in2_fmt)));
    }
  }

  // states per unit, in the beats each unit touches
  if (body.op == VecOp::kSoftmaxBlock) {
    const uint32_t per_unit = unit_rows(body);
    for (uint64_t first = 0; first < rows; first += per_unit) {
      const uint64_t last = std::min<uint64_t>(rows, first + per_unit);
      regions.reads.push_back(beats_of(body.aux_addr + 16 * first, body.aux_addr + 16 * last));
    }
  }

  // rotary table row once per unit
  if (body.op == VecOp::kRotary && body.head_dim != 0) {
    const uint64_t unit  = kUnitElems / body.head_dim * body.head_dim;
    const uint64_t units = ceil_div(cols, unit);
    for (uint64_t row = 0; row < rows; ++row) {
      const uint64_t position = memory.read_u32(body.aux_addr + 4 * row);
      const uint64_t table    = (body.p_addr + position * 4 * body.head_dim) % kAddressSpan;
      for (uint64_t u = 0; u < units; ++u) {
        regions.reads.push_back(beats_of(table, table + 4ull * body.head_dim));
      }
    }
  }

  // Y rows and states, exactly
  const uint64_t y_bytes = body.op == VecOp::kTopk ? 8ull * body.topk_k : cols * vec_out_size(body.out_fmt);
  if (body.y_layout != kVecLayoutRows) {
    // a KV cache entry, one byte per element
    for (uint32_t i = 0; i < body.cols; ++i) {
      const uint64_t address = vector_entry_address(body, i);
      if (!regions.writes.empty() && regions.writes.back().end == address) {
        ++regions.writes.back().end;
      } else {
        regions.writes.push_back(Range{address, address + 1});
      }
    }
  } else {
    for (uint64_t row = 0; row < rows; ++row) {
      const uint64_t y = body.y_addr + row * body.y_stride;
      regions.writes.push_back(Range{y, y + y_bytes});
    }
  }
  if (body.op == VecOp::kSoftmaxBlock) {
    regions.writes.push_back(Range{body.aux_addr, body.aux_addr + 16 * rows});
  }
  return regions;
}

CmdSlot encode_vector(const Header& header, const VectorBody& body) {
  CmdSlot slot  = encode_header(header);
  slot.words[3] = static_cast<uint64_t>(body.op) | uint64_t{static_cast<uint8_t>(body.in_fmt)} << 8 |
                  uint64_t{static_cast<uint8_t>(body.in2_fmt)} << 10 |
                  uint64_t{static_cast<uint8_t>(body.out_fmt)} << 12 |
                  uint64_t{static_cast<uint8_t>(body.act)} << 14 | uint64_t{body.len_en} << 16 |
                  uint64_t{body.chan_en} << 17 | uint64_t{body.topk_all} << 18 | uint64_t{body.topk_k} << 20 |
                  uint64_t{body.y_layout & 3u} << 24 | uint64_t{body.rows} << 32;
  slot.words[4]  = uint64_t{body.cols} | uint64_t{body.head_dim} << 16 | uint64_t{float_bits(body.scale)} << 32;
  slot.words[5]  = uint64_t{float_bits(body.eps)} | uint64_t{float_bits(body.out_scale)} << 32;
  slot.words[6]  = body.x_addr;
  slot.words[7]  = body.x2_addr;
  slot.words[8]  = body.y_addr;
  slot.words[9]  = body.p_addr;
  slot.words[10] = body.b_addr;
  slot.words[11] = body.len_addr;
  slot.words[12] = body.aux_addr;
  slot.words[13] = uint64_t{body.x_stride} | uint64_t{body.x2_stride} << 32;
  slot.words[14] = body.y_stride;
  return slot;
}

bool Model::vector_illegal(const CmdSlot& slot) const {
  const Header     header = decode_header(slot);
  const VectorBody body   = vector_decode(slot.words.data());
  return !vector_legal(body, slot.words.data(), header.pu_mask, header.dataflow, header.policy, cfg_.num_pu);
}

uint64_t Model::vector_cycle_bound(const CmdSlot& slot) const {
  return vector_bound(vector_decode(slot.words.data()), latency.read, latency.response);
}

// the element-wise operators, RMSNORM and SOFTMAX are built
bool Model::vector_runs(const CmdSlot& slot) const {
  if (vector_built) {
    return true;
  }
  const VectorBody body = vector_decode(slot.words.data());
  switch (body.op) {
    case VecOp::kAdd:
    case VecOp::kDequant:
    case VecOp::kRequant:
    case VecOp::kMul:
    case VecOp::kSilu:
    case VecOp::kGelu:
    case VecOp::kRmsNorm:
    case VecOp::kSoftmax:
      return true;
    default:
      return false;
  }
}

void Model::mark_vector_outputs(const CmdSlot& slot, bool unspecified_data) {
  if (!vector_runs(slot) || vector_illegal(slot)) {
    return;
  }
  const Header     header = decode_header(slot);
  const VectorBody body   = vector_decode(slot.words.data());
  for (unsigned pu = 0; pu < cfg_.num_pu; ++pu) {
    if (((header.pu_mask >> pu) & 1u) == 0) {
      continue;
    }
    for (const Range& range : vector_regions(body, hbm[pu]).writes) {
      writable[pu].push_back(range);
      if (unspecified_data) {
        unspecified[pu].push_back(range);
      }
    }
  }
}

// Every PU of PU_MASK runs the whole command on its own memory. The error
// code, PU and address come from the lowest PU with an HBM error.
void Model::run_vector(const CmdSlot& slot, Outcome& outcome) {
  const Header     header = decode_header(slot);
  const VectorBody body   = vector_decode(slot.words.data());
  CplRecord&       record = outcome.record;
  uint16_t         failing = 0;
  HbmFault         first;
  bool             faulted = false;
  for (unsigned pu = 0; pu < cfg_.num_pu; ++pu) {
    if (((header.pu_mask >> pu) & 1u) == 0) {
      continue;
    }
    const VectorRegions regions = vector_regions(body, hbm[pu]);
    outcome.reads_per_pu[pu]    = regions.reads;
    for (auto fault = faults.begin(); fault != faults.end();) {
      const bool is_read = fault->code == kErrRdSlverr || fault->code == kErrRdDecerr;
      if (fault->pu != pu || !in_ranges(is_read ? regions.reads : regions.writes, fault->address)) {
        ++fault;
        continue;
      }
      failing |= static_cast<uint16_t>(1u << pu);
      if (!faulted) {
        first   = *fault;
        faulted = true;
      }
      fault = faults.erase(fault);
    }
  }
  if (faulted) {
    record.status        = kStatusFailed;
    record.err_code      = first.code;
    record.err_pu_mask   = failing;
    record.err_addr      = first.burst_addr;
    outcome.error        = true;
    outcome.error_record = ErrRecord{first.code, header.opcode, static_cast<uint8_t>(first.pu), record.seq,
                                     first.burst_addr};
    err_halt             = true;
    mark_vector_outputs(slot, true);
    return;
  }
  mark_vector_outputs(slot, false);
  for (unsigned pu = 0; pu < cfg_.num_pu; ++pu) {
    if (((header.pu_mask >> pu) & 1u) != 0) {
      vector_execute(body, hbm[pu]);
    }
  }
  record.status = kStatusOk;
}

}  // namespace gn
