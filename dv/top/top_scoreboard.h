#pragma once

#include <algorithm>
#include <array>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "dhk_model.h"
#include "top_bench.h"
#include "top_entropy.h"
#include "top_keys.h"
#include "top_software.h"

namespace top {

constexpr uint64_t NEVER = ~uint64_t(0);

// SLOT STATE
// A slot the scoreboard knows to be valid but whose key it cannot name (a KEYGEN whose ek
// differed from the model) has an empty dk, and K from it is not compared.
struct SlotKey {
  bool valid = false;
  int pset = 0;
  uint32_t policy = DHK_POLICY_MEMORY;
  Bytes dk;

  bool operator==(const SlotKey& other) const {
    if (valid != other.valid) return false;
    return !valid || (pset == other.pset && policy == other.policy && dk == other.dk);
  }
};

using Slots = std::array<SlotKey, DHK_KEYSLOTS>;

// JOBS
enum class Fault { NONE, READ, WRITE_OUT, WRITE_KEY, ENTROPY };

struct RandomJob {
  uint16_t number = 0;  // descriptor number since the last soft reset
  Descriptor desc;
  Bytes input;  // dk, ek or c as placed at in_addr
  Fault fault = Fault::NONE;
  uint32_t fault_addr = 0;
  uint8_t fault_resp = AXI_SLVERR;
  long entropy_after = 0;  // words taken before i_es_error rises
  uint64_t doorbell_cycle = NEVER;
  bool keybus_lock = false;  // KEYBUS_LOCK set when its descriptor checks ran
  bool posted = false;
  bool resolved = false;
};

inline long entropy_words(uint32_t opcode) {
  switch (opcode) {
    case DHK_OP_KEYGEN: return 60;
    case DHK_OP_ENCAPS: return 36;
    case DHK_OP_IMPORT:
    case DHK_OP_DECAPS: return 10;
    default: return 0;
  }
}

inline bool valid_pset(uint32_t pset) { return pset <= DHK_PSET_1024; }

inline size_t input_bytes(const Descriptor& desc) {
  if (!valid_pset(desc.pset)) return 0;
  dhk::Params p = dhk::params(int(desc.pset));
  switch (desc.opcode) {
    case DHK_OP_IMPORT: return p.dk_bytes;
    case DHK_OP_ENCAPS: return p.ek_bytes;
    case DHK_OP_DECAPS: return p.ct_bytes;
    default: return 0;
  }
}

inline size_t output_bytes(const Descriptor& desc) {
  if (!valid_pset(desc.pset)) return 0;
  dhk::Params p = dhk::params(int(desc.pset));
  switch (desc.opcode) {
    case DHK_OP_KEYGEN: return p.ek_bytes;
    case DHK_OP_ENCAPS: return p.ct_bytes;
    default: return 0;
  }
}

inline bool runs_past_end(uint32_t addr, size_t bytes) { return uint64_t(addr) + bytes - 1 > 0xFFFFFFFFull; }

// PREDICTION
struct Outcome {
  uint32_t status = DHK_ST_OK;
  bool checked = false;  // passed the descriptor checks
  bool keybus = false;   // effective policy of ENCAPS and DECAPS
  bool key_used = false;
  bool has_key = false;  // K reaches the output phase
  bool key_known = false;
  Bytes key;
  Bytes c;
  Bytes ek;
  SlotKey new_slot;  // IMPORT and KEYGEN that end OK
};

// What the job left behind, gathered by the driver.
struct Observed {
  Record record;
  std::vector<uint32_t> words;
  const KeyOffer* offer = nullptr;
  int offers_with_tag = 0;
  size_t key_written = 0;
  Bytes key_bytes;
  Bytes out_bytes;
  uint32_t keybus_timeout = 0;
};

inline Outcome predict(const RandomJob& job, const Slots& slots, const Observed& seen) {
  const Descriptor& d = job.desc;
  Outcome out;
  const SlotKey& slot = slots[d.slot & 3];

  // Descriptor checks, in the order of the specification
  bool bad = d.opcode < DHK_OP_KEYGEN || d.opcode > DHK_OP_ZEROIZE;
  bad = bad || (d.word0_extra & DHK_DESC_RSVD_MASK) != 0;
  for (uint32_t word : d.reserved) bad = bad || word != 0;
  bad = bad || (d.pset == 3 && d.opcode != DHK_OP_ZEROIZE);
  if (!bad) {
    bool in_used = d.opcode == DHK_OP_IMPORT || d.opcode == DHK_OP_ENCAPS || d.opcode == DHK_OP_DECAPS;
    bool out_used = d.opcode == DHK_OP_KEYGEN || d.opcode == DHK_OP_ENCAPS;
    if (d.opcode == DHK_OP_ENCAPS) out.keybus = job.keybus_lock || d.policy == DHK_POLICY_KEYBUS;
    if (d.opcode == DHK_OP_DECAPS) out.keybus = job.keybus_lock || (slot.valid && slot.policy == DHK_POLICY_KEYBUS);
    out.key_used = (d.opcode == DHK_OP_ENCAPS || d.opcode == DHK_OP_DECAPS) && !out.keybus;
    if (in_used) bad = bad || d.in_addr % DHK_BUF_ALIGN != 0 || runs_past_end(d.in_addr, input_bytes(d));
    if (out_used) bad = bad || d.out_addr % DHK_BUF_ALIGN != 0 || runs_past_end(d.out_addr, output_bytes(d));
    if (out.key_used) bad = bad || d.key_addr % DHK_KEY_ALIGN != 0 || runs_past_end(d.key_addr, DHK_K_BYTES);
  }
  if (bad) {
    out.status = DHK_ST_BAD_DESCRIPTOR;
    return out;
  }
  if (d.opcode == DHK_OP_DECAPS && !slot.valid) {
    out.status = DHK_ST_SLOT_EMPTY;
    return out;
  }
  if (d.opcode == DHK_OP_DECAPS && int(d.pset) != slot.pset) {
    out.status = DHK_ST_BAD_DESCRIPTOR;
    return out;
  }
  out.checked = true;
  if (d.opcode == DHK_OP_ZEROIZE) return out;

  // Load phase
  int pset = int(d.pset);
  uint32_t stored_policy = job.keybus_lock ? DHK_POLICY_KEYBUS : d.policy;
  bool reads = d.opcode != DHK_OP_KEYGEN;
  if (reads && job.fault == Fault::READ) {
    out.status = DHK_ST_DMA_READ;
    return out;
  }
  if (job.fault == Fault::ENTROPY && job.entropy_after < entropy_words(d.opcode)) {
    out.status = DHK_ST_ES_FAILURE;
    return out;
  }
  if (d.opcode == DHK_OP_IMPORT) {
    Bytes ek(job.input.begin() + long(dk_ek_offset(pset)), job.input.begin() + long(dk_hash_offset(pset)));
    if (!dhk::ek_modulus_ok(pset, ek)) {
      out.status = DHK_ST_EK_MODULUS;
    } else if (!dhk::dk_hash_ok(pset, job.input)) {
      out.status = DHK_ST_HASH_MISMATCH;
    } else {
      out.new_slot = SlotKey{true, pset, stored_policy, job.input};
    }
    return out;
  }
  if (d.opcode == DHK_OP_ENCAPS && !dhk::ek_modulus_ok(pset, job.input)) {
    out.status = DHK_ST_EK_MODULUS;
    return out;
  }

  // Compute and output phases
  if (d.opcode == DHK_OP_KEYGEN) {
    std::vector<Bytes> seeds = draw_seeds(seen.words, 0, 2).seeds;
    dhk::KeyPair pair = dhk::mlkem_keygen(pset, seeds[0].data(), seeds[1].data());
    out.ek = pair.ek;
    out.new_slot = SlotKey{true, pset, stored_policy, pair.dk};
    if (job.fault == Fault::WRITE_OUT) out.status = DHK_ST_DMA_WRITE;
    return out;
  }
  if (d.opcode == DHK_OP_ENCAPS) {
    Bytes m = draw_seeds(seen.words, 0, 1).seeds[0];
    dhk::EncapsResult result = dhk::mlkem_encaps(pset, job.input, m.data());
    out.c = result.c;
    out.key = result.K;
    out.key_known = true;
    if (job.fault == Fault::WRITE_OUT) {
      out.status = DHK_ST_DMA_WRITE;
      return out;
    }
  } else {
    out.key_known = !slot.dk.empty();
    if (out.key_known) out.key = dhk::mlkem_decaps(pset, slot.dk, job.input);
  }
  out.has_key = true;
  if (!out.keybus && job.fault == Fault::WRITE_KEY) out.status = DHK_ST_DMA_WRITE;
  if (out.keybus && seen.offer && !seen.offer->taken) out.status = DHK_ST_KEYBUS_TIMEOUT;
  return out;
}

// COMPARISON
enum class AbortClass { NONE, EITHER, MUST };

class Findings {
 public:
  void add(const char* fmt, ...) {
    char text[256];
    va_list args;
    va_start(args, fmt);
    std::vsnprintf(text, sizeof text, fmt, args);
    va_end(args);
    list.push_back(text);
  }
  bool empty() const { return list.empty(); }
  std::vector<std::string> list;
};

// Differences between what the job left and what the specification allows for it.
inline Findings compare(const RandomJob& job, const Outcome& want, const Observed& seen, AbortClass abort_class) {
  Findings f;
  uint32_t status = seen.record.status;
  bool allowed = abort_class == AbortClass::MUST    ? status == DHK_ST_ABORTED
                 : abort_class == AbortClass::EITHER ? status == DHK_ST_ABORTED || status == want.status
                                                     : status == want.status;
  if (!allowed) {
    f.add("status %s, expected %s%s", status_name(status), status_name(want.status),
          abort_class == AbortClass::MUST ? " or rather ABORTED" : abort_class == AbortClass::EITHER ? " or ABORTED" : "");
    return f;
  }
  if (seen.offers_with_tag > 1) f.add("%d key-bus offers with its tag", seen.offers_with_tag);

  if (status == DHK_ST_ABORTED) {
    // K is never half written, and whatever left the engine is the right K
    if (seen.key_written != 0) {
      if (seen.key_written != DHK_K_BYTES || !want.key_used) f.add("%zu bytes of K written", seen.key_written);
      else if (want.key_known && seen.key_bytes != want.key) f.add("K written under ABORTED differs from the model");
    }
    if (seen.offer && (!want.keybus || (want.key_known && seen.offer->key != want.key))) {
      f.add("key-bus offer under ABORTED with a K other than the model's");
    }
    return f;
  }

  if (status == DHK_ST_OK) {
    if (job.desc.opcode == DHK_OP_KEYGEN && seen.out_bytes != want.ek) f.add("ek in memory differs from the model");
    if (job.desc.opcode == DHK_OP_ENCAPS && seen.out_bytes != want.c) f.add("c in memory differs from the model");
    if (seen.words.size() != size_t(entropy_words(job.desc.opcode))) {
      f.add("%zu entropy words taken, expected %ld", seen.words.size(), entropy_words(job.desc.opcode));
    }
  }

  bool delivered = status == DHK_ST_OK && want.has_key;
  if (delivered && !want.keybus) {
    if (seen.key_written != DHK_K_BYTES) f.add("%zu bytes of K written, expected 32", seen.key_written);
    else if (want.key_known && seen.key_bytes != want.key) f.add("K in memory differs from the model");
  } else if (seen.key_written != 0) {
    f.add("%zu bytes written at key_addr", seen.key_written);
  }

  bool offered = want.keybus && want.has_key && (status == DHK_ST_OK || status == DHK_ST_KEYBUS_TIMEOUT);
  if (offered) {
    if (!seen.offer) {
      f.add("no key-bus offer");
    } else {
      if (want.key_known && seen.offer->key != want.key) f.add("K on the key bus differs from the model");
      if (status == DHK_ST_OK && !seen.offer->taken) f.add("offer withdrawn under OK");
      if (status == DHK_ST_KEYBUS_TIMEOUT) {
        uint64_t length = seen.offer->end - seen.offer->start;
        uint64_t limit = std::max<uint64_t>(seen.keybus_timeout, 1);
        if (length != limit) f.add("withdrawn offer lasted %lu cycles, KEYBUS_TIMEOUT %lu", (unsigned long)length,
                                   (unsigned long)limit);
      }
    }
  } else if (seen.offer) {
    f.add("key-bus offer that the job must not make");
  }
  return f;
}

// EFFECT ON THE SLOTS
// Every state the slots may be in after the job. Only an IMPORT, KEYGEN or ZEROIZE that was
// running when an abort or soft reset took effect leaves two, because it may or may not have
// passed its descriptor checks.
inline std::vector<Slots> apply(const RandomJob& job, const Outcome& want, const Observed& seen, bool running,
                                Slots slots) {
  const Descriptor& d = job.desc;
  SlotKey& target = slots[d.slot & 3];
  uint32_t status = seen.record.status;
  bool loads = d.opcode == DHK_OP_IMPORT || d.opcode == DHK_OP_KEYGEN;
  if (status == DHK_ST_OK) {
    if (loads) {
      target = want.new_slot;
      uint32_t policy = job.keybus_lock ? DHK_POLICY_KEYBUS : d.policy;
      if (!target.valid) target = SlotKey{true, int(d.pset & 3), policy, Bytes{}};
      if (d.opcode == DHK_OP_KEYGEN && seen.out_bytes != want.ek) target.dk.clear();
    }
    if (d.opcode == DHK_OP_ZEROIZE) target = SlotKey{};
    return {slots};
  }
  if (status == DHK_ST_ABORTED) {
    if (!(loads || d.opcode == DHK_OP_ZEROIZE) || !running) return {slots};
    Slots cleared = slots;
    cleared[d.slot & 3] = SlotKey{};
    return {slots, cleared};
  }
  if (loads && want.checked) target = SlotKey{};
  return {slots};
}

inline void add_unique(std::vector<Slots>& worlds, const Slots& slots) {
  if (std::find(worlds.begin(), worlds.end(), slots) == worlds.end()) worlds.push_back(slots);
}

}  // namespace top
