#include <openssl/core_names.h>
#include <openssl/evp.h>
#include <openssl/params.h>

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <string>

#include "dhk_model.h"
#include "tb_check.h"

using dhk::Bytes;
using dhk::N;
using dhk::Poly;
using dhk::PolyVec;
using dhk::Q;

long tb_checks = 0;

namespace {

constexpr uint64_t PRNG_SEED = 0x64686b2d6d6f646cULL;
constexpr int KEYS_PER_SET = 4;
constexpr int FLIPS_PER_REGION = 6;
const char* const ALG_NAMES[3] = {"ML-KEM-512", "ML-KEM-768", "ML-KEM-1024"};

// TEST PRNG
struct SplitMix {
  uint64_t state;
  uint64_t next() {
    uint64_t z = (state += 0x9e3779b97f4a7c15ULL);
    z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ULL;
    z = (z ^ (z >> 27)) * 0x94d049bb133111ebULL;
    return z ^ (z >> 31);
  }
  uint32_t below(uint32_t bound) { return static_cast<uint32_t>(next() % bound); }
  Bytes bytes(size_t n) {
    Bytes out(n);
    for (auto& b : out) b = static_cast<uint8_t>(next());
    return out;
  }
  Poly poly() {
    Poly p;
    for (auto& x : p) x = static_cast<uint16_t>(below(Q));
    return p;
  }
};

SplitMix rng{PRNG_SEED};

std::string hex(const Bytes& b, size_t max = 16) {
  std::string s;
  char buf[3];
  for (size_t i = 0; i < b.size() && i < max; ++i) {
    std::snprintf(buf, sizeof buf, "%02x", b[i]);
    s += buf;
  }
  return s;
}

// OPENSSL REFERENCE
Bytes ossl_digest(const char* name, const Bytes& in, size_t out_bytes, bool xof) {
  Bytes out(out_bytes);
  EVP_MD* md = EVP_MD_fetch(nullptr, name, nullptr);
  EVP_MD_CTX* ctx = EVP_MD_CTX_new();
  bool ok = md != nullptr && ctx != nullptr && EVP_DigestInit_ex2(ctx, md, nullptr) == 1 &&
            EVP_DigestUpdate(ctx, in.data(), in.size()) == 1;
  if (ok && xof) {
    ok = EVP_DigestFinalXOF(ctx, out.data(), out_bytes) == 1;
  } else if (ok) {
    unsigned int len = 0;
    ok = EVP_DigestFinal_ex(ctx, out.data(), &len) == 1 && len == out_bytes;
  }
  EVP_MD_CTX_free(ctx);
  EVP_MD_free(md);
  TB_CHECK(ok, "OpenSSL digest %s failed", name);
  return out;
}

Bytes raw_key(EVP_PKEY* pkey, bool is_private) {
  size_t len = 0;
  Bytes out;
  auto get = is_private ? EVP_PKEY_get_raw_private_key : EVP_PKEY_get_raw_public_key;
  if (pkey != nullptr && get(pkey, nullptr, &len) == 1) {
    out.resize(len);
    if (get(pkey, out.data(), &len) != 1) out.clear();
  }
  return out;
}

EVP_PKEY* ossl_keygen(int pset, const Bytes& seed) {
  EVP_PKEY_CTX* ctx = EVP_PKEY_CTX_new_from_name(nullptr, ALG_NAMES[pset], nullptr);
  EVP_PKEY* pkey = nullptr;
  OSSL_PARAM params[] = {
      OSSL_PARAM_construct_octet_string(OSSL_PKEY_PARAM_ML_KEM_SEED,
                                        const_cast<uint8_t*>(seed.data()), seed.size()),
      OSSL_PARAM_construct_end()};
  if (ctx == nullptr || EVP_PKEY_keygen_init(ctx) != 1 || EVP_PKEY_CTX_set_params(ctx, params) != 1 ||
      EVP_PKEY_generate(ctx, &pkey) != 1) {
    pkey = nullptr;
  }
  EVP_PKEY_CTX_free(ctx);
  return pkey;
}

bool ossl_encaps(EVP_PKEY* pkey, const Bytes& m, Bytes& c, Bytes& key) {
  EVP_PKEY_CTX* ctx = EVP_PKEY_CTX_new_from_pkey(nullptr, pkey, nullptr);
  OSSL_PARAM params[] = {OSSL_PARAM_construct_octet_string(
                             OSSL_KEM_PARAM_IKME, const_cast<uint8_t*>(m.data()), m.size()),
                         OSSL_PARAM_construct_end()};
  size_t c_len = 0;
  size_t key_len = 0;
  bool ok = ctx != nullptr && EVP_PKEY_encapsulate_init(ctx, params) == 1 &&
            EVP_PKEY_encapsulate(ctx, nullptr, &c_len, nullptr, &key_len) == 1;
  if (ok) {
    c.resize(c_len);
    key.resize(key_len);
    ok = EVP_PKEY_encapsulate(ctx, c.data(), &c_len, key.data(), &key_len) == 1;
  }
  EVP_PKEY_CTX_free(ctx);
  return ok;
}

bool ossl_decaps(EVP_PKEY* pkey, const Bytes& c, Bytes& key) {
  EVP_PKEY_CTX* ctx = EVP_PKEY_CTX_new_from_pkey(nullptr, pkey, nullptr);
  size_t key_len = 0;
  bool ok = ctx != nullptr && EVP_PKEY_decapsulate_init(ctx, nullptr) == 1 &&
            EVP_PKEY_decapsulate(ctx, nullptr, &key_len, c.data(), c.size()) == 1;
  if (ok) {
    key.resize(key_len);
    ok = EVP_PKEY_decapsulate(ctx, key.data(), &key_len, c.data(), c.size()) == 1;
  }
  EVP_PKEY_CTX_free(ctx);
  return ok;
}

// HASHES
void check_hashes() {
  std::vector<size_t> lengths;
  for (size_t len = 0; len <= 300; ++len) lengths.push_back(len);
  for (size_t rate : {72, 136, 168}) {
    for (size_t blocks = 1; blocks <= 4; ++blocks) {
      for (int delta = -1; delta <= 1; ++delta) lengths.push_back(rate * blocks + delta);
    }
  }
  lengths.push_back(1000);
  lengths.push_back(4096);

  for (size_t len : lengths) {
    Bytes in = rng.bytes(len);
    TB_CHECK(dhk::sha3_256(in) == ossl_digest("SHA3-256", in, 32, false), "SHA3-256 length %zu", len);
    TB_CHECK(dhk::sha3_512(in) == ossl_digest("SHA3-512", in, 64, false), "SHA3-512 length %zu", len);
  }

  const size_t out_lengths[] = {1, 31, 32, 64, 135, 136, 137, 167, 168, 169, 336, 337, 840, 1000};
  for (size_t len : lengths) {
    Bytes in = rng.bytes(len);
    size_t out = out_lengths[rng.below(sizeof out_lengths / sizeof out_lengths[0])];
    TB_CHECK(dhk::shake128(in, out) == ossl_digest("SHAKE128", in, out, true),
             "SHAKE128 length %zu out %zu", len, out);
    TB_CHECK(dhk::shake256(in, out) == ossl_digest("SHAKE256", in, out, true),
             "SHAKE256 length %zu out %zu", len, out);
  }
}

// ARITHMETIC
unsigned bit_rev7(unsigned i) {
  unsigned r = 0;
  for (int b = 0; b < 7; ++b) r |= ((i >> b) & 1) << (6 - b);
  return r;
}

uint32_t pow_mod(uint32_t base, unsigned exp) {
  uint32_t r = 1;
  for (unsigned e = 0; e < exp; ++e) r = r * base % Q;
  return r;
}

Poly schoolbook(const Poly& a, const Poly& b) {
  std::vector<int64_t> acc(N, 0);
  for (int i = 0; i < N; ++i) {
    for (int j = 0; j < N; ++j) {
      int64_t p = int64_t{a[i]} * b[j];
      if (i + j < N) {
        acc[i + j] += p;
      } else {
        acc[i + j - N] -= p;
      }
    }
  }
  Poly r;
  for (int i = 0; i < N; ++i) r[i] = dhk::mod_q(acc[i]);
  return r;
}

void check_ntt() {
  for (unsigned i = 0; i < 128; ++i) {
    TB_CHECK(dhk::ZETAS[i] == pow_mod(17, bit_rev7(i)), "ZETAS[%u] = %u", i, dhk::ZETAS[i]);
  }
  TB_CHECK(pow_mod(17, 128) == Q - 1, "17 is not a primitive 256th root");

  for (int trial = 0; trial < 20; ++trial) {
    Poly f = rng.poly();
    Poly g = rng.poly();
    Poly f_hat = dhk::ntt(f);

    // NTT as residues modulo X^2 - zeta^(2 BitRev7(i) + 1)
    bool residues_ok = true;
    for (unsigned i = 0; i < 128; ++i) {
      uint32_t gamma = pow_mod(17, 2 * bit_rev7(i) + 1);
      int64_t even = 0;
      int64_t odd = 0;
      uint32_t power = 1;
      for (int j = 0; j < N / 2; ++j) {
        even += int64_t{f[2 * j]} * power;
        odd += int64_t{f[2 * j + 1]} * power;
        power = power * gamma % Q;
      }
      residues_ok &= f_hat[2 * i] == dhk::mod_q(even) && f_hat[2 * i + 1] == dhk::mod_q(odd);
    }
    TB_CHECK(residues_ok, "NTT residues, trial %d", trial);

    TB_CHECK(dhk::intt(f_hat) == f, "INTT(NTT(f)) != f, trial %d", trial);
    TB_CHECK(dhk::ntt(dhk::intt(f)) == f, "NTT(INTT(f)) != f, trial %d", trial);
    TB_CHECK(dhk::intt(dhk::basemul(f_hat, dhk::ntt(g))) == schoolbook(f, g),
             "basemul disagrees with negacyclic product, trial %d", trial);
    TB_CHECK(dhk::ntt(dhk::poly_add(f, g)) == dhk::poly_add(f_hat, dhk::ntt(g)), "NTT linearity, trial %d",
             trial);

    Poly sum = dhk::poly_add(f, g);
    Poly diff = dhk::poly_sub(f, g);
    bool add_ok = true;
    for (int n = 0; n < N; ++n) {
      add_ok &= sum[n] == (f[n] + g[n]) % Q && diff[n] == (f[n] + Q - g[n]) % Q;
    }
    TB_CHECK(add_ok, "poly_add or poly_sub, trial %d", trial);
  }

  // public edge values
  Poly edge{};
  for (int n = 0; n < N; ++n) edge[n] = n % 2 == 0 ? Q - 1 : 0;
  TB_CHECK(dhk::intt(dhk::ntt(edge)) == edge, "NTT round trip of q-1 pattern");
  TB_CHECK(dhk::intt(dhk::basemul(dhk::ntt(edge), dhk::ntt(edge))) == schoolbook(edge, edge),
           "basemul of q-1 pattern");
}

// Compress_d(x) = c exactly when 2^(d+1) x lies strictly inside ((2c - 1) q, (2c + 1) q) modulo
// 2^(d+1) q. Ties cannot occur because q is odd.
bool in_rounding_interval(uint32_t x, uint32_t c, int d) {
  const uint64_t twice = uint64_t{2} << d;
  const uint64_t period = twice * Q;
  const uint64_t low = (2 * uint64_t{c} + twice - 1) % twice * Q;
  const uint64_t offset = ((uint64_t{x} << (d + 1)) + period - low) % period;
  return offset > 0 && offset < 2 * uint64_t{Q};
}

void check_compress() {
  for (int d : {1, 4, 5, 10, 11}) {
    const uint64_t two_d = uint64_t{1} << d;
    uint64_t compress_errors = 0;
    for (uint32_t x = 0; x < Q; ++x) {
      uint16_t y = dhk::compress(static_cast<uint16_t>(x), d);
      if (y >= two_d || !in_rounding_interval(x, y, d)) ++compress_errors;
    }
    TB_CHECK(compress_errors == 0, "Compress_%d: %llu values off", d, (unsigned long long)compress_errors);

    uint64_t decompress_errors = 0;
    for (uint32_t y = 0; y < two_d; ++y) {
      uint16_t x = dhk::decompress(static_cast<uint16_t>(y), d);
      int64_t scaled = int64_t{x} * int64_t(two_d) - int64_t{Q} * y;
      if (x >= Q || scaled > int64_t(two_d / 2) || scaled <= -int64_t(two_d / 2)) ++decompress_errors;
      if (dhk::compress(x, d) != y) ++decompress_errors;
    }
    TB_CHECK(decompress_errors == 0, "Decompress_%d: %llu values off", d, (unsigned long long)decompress_errors);
  }
}

// LANE RULE
void check_lane() {
  for (int d : {1, 4, 5, 10, 11}) {
    const uint32_t two_d = 1u << d;
    uint32_t total = 0;
    for (uint32_t c = 0; c < two_d; ++c) {
      // accepted x form one interval mod q, so there is exactly one rising edge around the circle
      int edges = 0;
      uint32_t accepted = 0;
      bool rule_ok = true;
      for (uint32_t x = 0; x < Q; ++x) {
        bool here = dhk::lane_match(static_cast<uint16_t>(x), static_cast<uint16_t>(c), d);
        bool before = dhk::lane_match(static_cast<uint16_t>((x + Q - 1) % Q), static_cast<uint16_t>(c), d);
        rule_ok &= here == in_rounding_interval(x, c, d);
        edges += here && !before;
        accepted += here;
      }
      total += accepted;
      TB_CHECK(rule_ok, "lane_match rule, d = %d, c = %u", d, c);
      TB_CHECK(edges == (accepted == 0 ? 0 : 1), "lane_match set not one interval, d = %d, c = %u", d, c);
      if (d <= 5) TB_CHECK(accepted > 0, "no x accepted for d = %d, c = %u", d, c);
    }
    TB_CHECK(total == Q, "lane_match partition, d = %d, total %u", d, total);
  }
}

// ENCODING
void check_encoding() {
  for (int d = 1; d <= 12; ++d) {
    for (int trial = 0; trial < 8; ++trial) {
      Poly f;
      uint32_t limit = d == 12 ? Q : 1u << d;
      for (auto& x : f) x = static_cast<uint16_t>(rng.below(limit));
      Bytes enc = dhk::byte_encode(f, d);
      TB_CHECK(enc.size() == size_t(32 * d), "ByteEncode_%d length %zu", d, enc.size());
      TB_CHECK(dhk::byte_decode(enc, d) == f, "ByteDecode_%d(ByteEncode_%d(f)) != f", d, d);
    }
  }

  // bit order, little-endian within and across bytes
  Poly f{};
  f[0] = 0xabc;
  f[1] = 0x123;
  Bytes enc = dhk::byte_encode(f, 12);
  TB_CHECK(enc[0] == 0xbc && enc[1] == 0x3a && enc[2] == 0x12, "ByteEncode_12 order %s", hex(enc, 3).c_str());
  Poly bits{};
  bits[0] = 1;
  bits[9] = 1;
  enc = dhk::byte_encode(bits, 1);
  TB_CHECK(enc[0] == 0x01 && enc[1] == 0x02, "ByteEncode_1 order %s", hex(enc, 2).c_str());

  // ByteDecode_12 reduces mod q
  Bytes raw(384, 0xff);
  Poly reduced = dhk::byte_decode(raw, 12);
  TB_CHECK(std::all_of(reduced.begin(), reduced.end(), [](uint16_t x) { return x == 4095 % Q; }),
           "ByteDecode_12 does not reduce 4095");
}

// TRIVIUM
// Known answers from the eSTREAM Trivium test vectors (80-bit key, 80-bit IV), Set 1 vector 0
// and Set 6 vector 0. Those vectors list key and IV with K_1 as the most significant bit of the
// last byte and the keystream with z_1 as the least significant bit of the first byte.
std::array<uint8_t, 10> from_estream(const uint8_t in[10]) {
  std::array<uint8_t, 10> out{};
  for (int i = 0; i < 80; ++i) {
    int source = 79 - i;
    out[i / 8] |= static_cast<uint8_t>(((in[source / 8] >> (source % 8)) & 1) << (i % 8));
  }
  return out;
}

void check_trivium() {
  struct Vector {
    uint8_t key[10];
    uint8_t iv[10];
    size_t offset;
    uint8_t stream[8];
  };
  const Vector vectors[] = {
      {{0x80, 0, 0, 0, 0, 0, 0, 0, 0, 0}, {0}, 0, {0x38, 0xeb, 0x86, 0xff, 0x73, 0x0d, 0x7a, 0x9c}},
      {{0x00, 0x53, 0xa6, 0xf9, 0x4c, 0x9f, 0xf2, 0x45, 0x98, 0xeb},
       {0x0d, 0x74, 0xdb, 0x42, 0xa9, 0x10, 0x77, 0xde, 0x45, 0xac},
       0,
       {0xf4, 0xcd, 0x95, 0x4a, 0x71, 0x7f, 0x26, 0xa7}},
      {{0x00, 0x53, 0xa6, 0xf9, 0x4c, 0x9f, 0xf2, 0x45, 0x98, 0xeb},
       {0x0d, 0x74, 0xdb, 0x42, 0xa9, 0x10, 0x77, 0xde, 0x45, 0xac},
       65536,
       {0x01, 0x1a, 0x0d, 0x7e, 0xc3, 0x2f, 0xa1, 0x02}},
  };
  for (const Vector& v : vectors) {
    dhk::Trivium t;
    t.init(from_estream(v.key), from_estream(v.iv));
    for (size_t skip = 0; skip < v.offset / 8; ++skip) t.next64();
    Bytes got(8);
    uint64_t word = t.next64();
    for (int i = 0; i < 8; ++i) got[i] = static_cast<uint8_t>(word >> (8 * i));
    TB_CHECK(std::equal(got.begin(), got.end(), v.stream), "Trivium known answer at byte %zu: %s", v.offset,
             hex(got).c_str());
  }

  // next64 packs z_t into bit 0
  std::array<uint8_t, 10> key{};
  std::array<uint8_t, 10> iv{};
  for (auto& b : key) b = static_cast<uint8_t>(rng.next());
  for (auto& b : iv) b = static_cast<uint8_t>(rng.next());
  dhk::Trivium by_word;
  dhk::Trivium by_bit;
  by_word.init(key, iv);
  by_bit.init(key, iv);
  bool packing_ok = true;
  for (int w = 0; w < 16; ++w) {
    uint64_t word = by_word.next64();
    for (int i = 0; i < 64; ++i) packing_ok &= ((word >> i) & 1) == uint64_t{by_bit.next_bit()};
  }
  TB_CHECK(packing_ok, "Trivium next64 bit order");

  // key bit 0 is K_1 and IV bit 0 is IV_1
  std::array<uint8_t, 10> low_key{};
  low_key[0] = 0x01;
  uint8_t estream_key[10] = {0};
  estream_key[9] = 0x80;
  dhk::Trivium a;
  dhk::Trivium b;
  a.init(low_key, iv);
  b.init(from_estream(estream_key), iv);
  TB_CHECK(a.next64() == b.next64(), "Trivium key bit 0 is not K_1");
}

// ML-KEM
void coefficient_range_check(const Poly& p, int eta, bool& ok) {
  for (uint16_t x : p) ok &= x <= eta || x >= Q - eta;
}

void check_trace(int pset, const Bytes& dk, const Bytes& c, const dhk::DecapsTrace& t, bool expect_match) {
  const dhk::Params p = dhk::params(pset);
  const int k = p.k;
  const Bytes ek(dk.begin() + 384 * k, dk.begin() + 768 * k + 32);
  const Bytes h(dk.begin() + 768 * k + 32, dk.begin() + 768 * k + 64);
  const Bytes z(dk.begin() + 768 * k + 64, dk.end());

  // decryption side
  bool shapes = t.u.size() == size_t(k) && t.u_hat.size() == size_t(k) && t.r_vec.size() == size_t(k) &&
                t.r_hat.size() == size_t(k) && t.e1.size() == size_t(k) && t.a_hat_rows.size() == size_t(k) &&
                t.u_prime.size() == size_t(k) && t.lane_match.size() == size_t(k) * N + N &&
                t.m_prime.size() == 32 && t.K_prime.size() == 32 && t.r.size() == 32 && t.K_bar.size() == 32;
  TB_CHECK(shapes, "trace shapes, set %d", pset);
  if (!shapes) return;

  bool u_ok = true;
  for (int i = 0; i < k; ++i) {
    Bytes part(c.begin() + 32 * p.du * i, c.begin() + 32 * p.du * (i + 1));
    Poly cu = dhk::byte_decode(part, p.du);
    for (int n = 0; n < N; ++n) u_ok &= t.u[i][n] == dhk::decompress(cu[n], p.du);
    u_ok &= t.u_hat[i] == dhk::ntt(t.u[i]);
  }
  TB_CHECK(u_ok, "trace u or u_hat, set %d", pset);

  Poly acc{};
  for (int i = 0; i < k; ++i) {
    Bytes s_enc(dk.begin() + 384 * i, dk.begin() + 384 * (i + 1));
    acc = dhk::poly_add(acc, dhk::basemul(dhk::byte_decode(s_enc, 12), t.u_hat[i]));
  }
  TB_CHECK(t.w == dhk::poly_sub(t.v, dhk::intt(acc)), "trace w, set %d", pset);
  Poly m_bits;
  for (int n = 0; n < N; ++n) m_bits[n] = dhk::compress(t.w[n], 1);
  TB_CHECK(dhk::byte_encode(m_bits, 1) == t.m_prime, "trace m', set %d", pset);

  // hashes through OpenSSL
  Bytes g_in = t.m_prime;
  g_in.insert(g_in.end(), h.begin(), h.end());
  Bytes g = ossl_digest("SHA3-512", g_in, 64, false);
  TB_CHECK(Bytes(g.begin(), g.begin() + 32) == t.K_prime && Bytes(g.begin() + 32, g.end()) == t.r,
           "trace K' or r, set %d", pset);
  Bytes j_in = z;
  j_in.insert(j_in.end(), c.begin(), c.end());
  TB_CHECK(ossl_digest("SHAKE256", j_in, 32, true) == t.K_bar, "trace K-bar, set %d", pset);

  // re-encryption samples
  bool samples_ok = true;
  for (int i = 0; i < k; ++i) {
    samples_ok &= t.r_vec[i] == dhk::sample_cbd(dhk::prf(p.eta1, t.r.data(), uint8_t(i)), p.eta1);
    samples_ok &= t.e1[i] == dhk::sample_cbd(dhk::prf(p.eta2, t.r.data(), uint8_t(k + i)), p.eta2);
    samples_ok &= t.r_hat[i] == dhk::ntt(t.r_vec[i]);
    coefficient_range_check(t.r_vec[i], p.eta1, samples_ok);
    coefficient_range_check(t.e1[i], p.eta2, samples_ok);
  }
  samples_ok &= t.e2 == dhk::sample_cbd(dhk::prf(p.eta2, t.r.data(), uint8_t(2 * k)), p.eta2);
  coefficient_range_check(t.e2, p.eta2, samples_ok);
  TB_CHECK(samples_ok, "trace r, e1, e2 or r_hat, set %d", pset);

  bool a_ok = true;
  for (int i = 0; i < k; ++i) {
    a_ok &= t.a_hat_rows[i].size() == size_t(k);
    for (int j = 0; j < k && a_ok; ++j) {
      Poly expected;
      a_ok &= dhk::sample_ntt(ek.data() + 384 * k, uint8_t(j), uint8_t(i), expected);
      a_ok &= t.a_hat_rows[i][j] == expected;
      a_ok &= std::all_of(expected.begin(), expected.end(), [](uint16_t x) { return x < Q; });
    }
  }
  TB_CHECK(a_ok, "trace A_hat, set %d", pset);

  // u' and v'
  bool prime_ok = true;
  for (int i = 0; i < k; ++i) {
    Poly sum{};
    for (int j = 0; j < k; ++j) sum = dhk::poly_add(sum, dhk::basemul(t.a_hat_rows[j][i], t.r_hat[j]));
    prime_ok &= t.u_prime[i] == dhk::poly_add(dhk::intt(sum), t.e1[i]);
  }
  Poly v_sum{};
  for (int j = 0; j < k; ++j) {
    Bytes t_enc(ek.begin() + 384 * j, ek.begin() + 384 * (j + 1));
    v_sum = dhk::poly_add(v_sum, dhk::basemul(dhk::byte_decode(t_enc, 12), t.r_hat[j]));
  }
  Poly mu;
  Poly m_poly = dhk::byte_decode(t.m_prime, 1);
  for (int n = 0; n < N; ++n) mu[n] = m_poly[n] ? (Q + 1) / 2 : 0;
  prime_ok &= t.v_prime == dhk::poly_add(dhk::poly_add(dhk::intt(v_sum), t.e2), mu);
  TB_CHECK(prime_ok, "trace u' or v', set %d", pset);

  // recompression and lanes
  Bytes c_prime;
  for (int i = 0; i < k; ++i) {
    Poly cu;
    for (int n = 0; n < N; ++n) cu[n] = dhk::compress(t.u_prime[i][n], p.du);
    Bytes enc = dhk::byte_encode(cu, p.du);
    c_prime.insert(c_prime.end(), enc.begin(), enc.end());
  }
  Poly cv;
  for (int n = 0; n < N; ++n) cv[n] = dhk::compress(t.v_prime[n], p.dv);
  Bytes enc = dhk::byte_encode(cv, p.dv);
  c_prime.insert(c_prime.end(), enc.begin(), enc.end());
  TB_CHECK((c_prime == c) == expect_match, "recompressed u', v' against c, set %d", pset);

  bool all_lanes = std::all_of(t.lane_match.begin(), t.lane_match.end(), [](bool b) { return b; });
  TB_CHECK(t.match == expect_match, "trace match = %d, set %d", t.match, pset);
  TB_CHECK(all_lanes == t.match, "lanes all true = %d but match = %d, set %d", all_lanes, t.match, pset);
  TB_CHECK(t.K == (t.match ? t.K_prime : t.K_bar), "trace K selection, set %d", pset);
}

void check_ek_rules(int pset, const Bytes& ek, const Bytes& dk) {
  const dhk::Params p = dhk::params(pset);
  TB_CHECK(dhk::ek_modulus_ok(pset, ek), "valid ek refused, set %d", pset);
  TB_CHECK(dhk::dk_hash_ok(pset, dk), "valid dk refused, set %d", pset);

  // coefficient at or above q, then at q - 1
  const uint16_t values[] = {Q, Q + 1, 4095, static_cast<uint16_t>(Q + rng.below(4096 - Q)), Q - 1};
  for (uint16_t value : values) {
    int poly = static_cast<int>(rng.below(p.k));
    int coef = static_cast<int>(rng.below(N));
    Bytes bad = ek;
    Bytes part(bad.begin() + 384 * poly, bad.begin() + 384 * (poly + 1));
    Poly f = dhk::byte_decode(part, 12);
    f[coef] = 0;
    Bytes enc = dhk::byte_encode(f, 12);
    size_t bit = size_t(12) * coef;
    for (int b = 0; b < 12; ++b, ++bit) enc[bit / 8] |= static_cast<uint8_t>(((value >> b) & 1) << (bit % 8));
    std::copy(enc.begin(), enc.end(), bad.begin() + 384 * poly);

    bool expect_ok = value < Q;
    TB_CHECK(dhk::ek_modulus_ok(pset, bad) == expect_ok, "ek_modulus_ok with %u at [%d][%d], set %d", value,
             poly, coef, pset);
    EVP_PKEY* imported =
        EVP_PKEY_new_raw_public_key_ex(nullptr, ALG_NAMES[pset], nullptr, bad.data(), bad.size());
    TB_CHECK((imported != nullptr) == expect_ok, "OpenSSL ek import with %u, set %d", value, pset);
    EVP_PKEY_free(imported);
  }
  TB_CHECK(!dhk::ek_modulus_ok(pset, Bytes(ek.begin(), ek.end() - 1)), "short ek accepted, set %d", pset);

  // wrong H(ek) in dk
  Bytes bad_dk = dk;
  bad_dk[768 * p.k + 32 + rng.below(32)] ^= static_cast<uint8_t>(1u << rng.below(8));
  TB_CHECK(!dhk::dk_hash_ok(pset, bad_dk), "dk with altered H(ek) accepted, set %d", pset);
  bad_dk = dk;
  bad_dk[384 * p.k + rng.below(static_cast<uint32_t>(p.ek_bytes))] ^= 0x01;
  TB_CHECK(!dhk::dk_hash_ok(pset, bad_dk), "dk with altered ek accepted, set %d", pset);
}

// KEYGEN AND ENCAPS TRACES
// Each intermediate is recomputed from its neighbours and tied to the encoded outputs.
void check_keygen_trace(int pset, const Bytes& d, const Bytes& z, const dhk::KeyPair& kp) {
  const dhk::Params p = dhk::params(pset);
  dhk::KeyGenTrace t;
  dhk::KeyPair traced = dhk::mlkem_keygen(pset, d.data(), z.data(), &t);
  TB_CHECK(traced.ek == kp.ek && traced.dk == kp.dk, "keygen with a trace gives another key, set %d", pset);
  Bytes g_in = d;
  g_in.push_back(static_cast<uint8_t>(p.k));
  Bytes g = dhk::sha3_512(g_in);
  TB_CHECK(t.rho == Bytes(g.begin(), g.begin() + 32) && t.sigma == Bytes(g.begin() + 32, g.end()),
           "rho or sigma of the keygen trace, set %d", pset);
  TB_CHECK(Bytes(kp.ek.end() - 32, kp.ek.end()) == t.rho, "rho at the end of ek, set %d", pset);
  for (int i = 0; i < p.k; ++i) {
    TB_CHECK(t.s_hat[i] == dhk::ntt(t.s[i]) && t.e_hat[i] == dhk::ntt(t.e[i]), "s-hat or e-hat, set %d", pset);
    TB_CHECK(t.t_hat[i] == dhk::poly_add(t.as_hat[i], t.e_hat[i]), "t-hat = A-hat o s-hat + e-hat, set %d", pset);
    Bytes t_part(kp.ek.begin() + 384 * i, kp.ek.begin() + 384 * (i + 1));
    Bytes s_part(kp.dk.begin() + 384 * i, kp.dk.begin() + 384 * (i + 1));
    TB_CHECK(dhk::byte_decode(t_part, 12) == t.t_hat[i] && dhk::byte_decode(s_part, 12) == t.s_hat[i],
             "t-hat or s-hat against the encoded key, set %d", pset);
    for (int n = 0; n < N; ++n) {
      int centered_s = t.s[i][n] > Q / 2 ? t.s[i][n] - Q : t.s[i][n];
      int centered_e = t.e[i][n] > Q / 2 ? t.e[i][n] - Q : t.e[i][n];
      TB_CHECK(std::abs(centered_s) <= p.eta1 && std::abs(centered_e) <= p.eta1, "CBD sample out of range, set %d",
               pset);
    }
  }
}

void check_encaps_trace(int pset, const Bytes& dk, const Bytes& ek, const Bytes& m, const dhk::EncapsResult& enc) {
  const dhk::Params p = dhk::params(pset);
  dhk::EncapsTrace t;
  dhk::EncapsResult traced = dhk::mlkem_encaps(pset, ek, m.data(), &t);
  TB_CHECK(traced.c == enc.c && traced.K == enc.K && t.K == enc.K, "encaps with a trace differs, set %d", pset);
  TB_CHECK(t.h == dhk::sha3_256(ek), "H(ek) of the encaps trace, set %d", pset);

  // u and v compress and encode to c
  Bytes c;
  for (int i = 0; i < p.k; ++i) {
    TB_CHECK(t.r_hat[i] == dhk::ntt(t.r_vec[i]), "r-hat = NTT(r), set %d", pset);
    Poly compressed;
    for (int n = 0; n < N; ++n) compressed[n] = dhk::compress(t.u[i][n], p.du);
    Bytes part = dhk::byte_encode(compressed, p.du);
    c.insert(c.end(), part.begin(), part.end());
  }
  Poly compressed;
  for (int n = 0; n < N; ++n) compressed[n] = dhk::compress(t.v[n], p.dv);
  Bytes part = dhk::byte_encode(compressed, p.dv);
  c.insert(c.end(), part.begin(), part.end());
  TB_CHECK(c == enc.c, "u and v of the encaps trace do not give c, set %d", pset);
  for (int n = 0; n < N; ++n) {
    TB_CHECK(t.mu[n] == ((m[n / 8] >> (n % 8) & 1) ? (Q + 1) / 2 : 0), "Decompress_1(m), set %d", pset);
  }

  // The re-encryption of a decapsulation follows the same path
  dhk::DecapsTrace d;
  dhk::mlkem_decaps(pset, dk, enc.c, &d);
  TB_CHECK(d.r == t.r && d.r_vec == t.r_vec && d.e1 == t.e1 && d.e2 == t.e2 && d.u_prime == t.u &&
               d.v_prime == t.v && d.a_hat_rows == t.a_hat_rows,
           "encaps trace differs from the re-encryption of the decaps trace, set %d", pset);
}

void check_kem(int pset) {
  const dhk::Params p = dhk::params(pset);
  const int k = p.k;
  const size_t c1_bytes = size_t(32) * p.du * k;

  for (int key = 0; key < KEYS_PER_SET; ++key) {
    Bytes d = rng.bytes(32);
    Bytes z = rng.bytes(32);
    dhk::KeyPair kp = dhk::mlkem_keygen(pset, d.data(), z.data());
    TB_CHECK(kp.ek.size() == p.ek_bytes && kp.dk.size() == p.dk_bytes, "key sizes, set %d", pset);

    // key generation from the seed d || z
    Bytes seed = d;
    seed.insert(seed.end(), z.begin(), z.end());
    EVP_PKEY* ossl_key = ossl_keygen(pset, seed);
    TB_CHECK(ossl_key != nullptr, "OpenSSL keygen, set %d", pset);
    if (ossl_key == nullptr) continue;
    TB_CHECK(raw_key(ossl_key, false) == kp.ek, "ek differs from OpenSSL, set %d key %d: %s", pset, key,
             hex(kp.ek).c_str());
    TB_CHECK(raw_key(ossl_key, true) == kp.dk, "dk differs from OpenSSL, set %d key %d", pset, key);
    check_ek_rules(pset, kp.ek, kp.dk);
    check_keygen_trace(pset, d, z, kp);

    // encapsulation to the model's ek
    EVP_PKEY* peer = EVP_PKEY_new_raw_public_key_ex(nullptr, ALG_NAMES[pset], nullptr, kp.ek.data(), kp.ek.size());
    EVP_PKEY* own = EVP_PKEY_new_raw_private_key_ex(nullptr, ALG_NAMES[pset], nullptr, kp.dk.data(), kp.dk.size());
    TB_CHECK(peer != nullptr && own != nullptr, "OpenSSL import of model keys, set %d", pset);
    if (peer == nullptr || own == nullptr) {
      EVP_PKEY_free(peer);
      EVP_PKEY_free(own);
      EVP_PKEY_free(ossl_key);
      continue;
    }

    for (int message = 0; message < 2; ++message) {
      Bytes m = rng.bytes(32);
      dhk::EncapsResult enc = dhk::mlkem_encaps(pset, kp.ek, m.data());
      Bytes ossl_c;
      Bytes ossl_k;
      TB_CHECK(ossl_encaps(peer, m, ossl_c, ossl_k), "OpenSSL encapsulate, set %d", pset);
      TB_CHECK(enc.c.size() == p.ct_bytes && enc.c == ossl_c, "c differs from OpenSSL, set %d", pset);
      TB_CHECK(enc.K == ossl_k, "encapsulated K differs from OpenSSL, set %d", pset);
      check_encaps_trace(pset, kp.dk, kp.ek, m, enc);

      Bytes ossl_decapsulated;
      TB_CHECK(ossl_decaps(own, enc.c, ossl_decapsulated) && ossl_decapsulated == enc.K,
               "OpenSSL decapsulation of model c, set %d", pset);

      dhk::DecapsTrace trace;
      Bytes k_model = dhk::mlkem_decaps(pset, kp.dk, enc.c, &trace);
      TB_CHECK(k_model == enc.K, "model decapsulation, set %d", pset);
      TB_CHECK(trace.m_prime == m, "m' != m on a valid c, set %d", pset);
      check_trace(pset, kp.dk, enc.c, trace, true);

      // one flipped bit in c1, then in c2, first and last bits included
      for (int region = 0; region < 2; ++region) {
        size_t base = region == 0 ? 0 : c1_bytes;
        size_t bits = 8 * (region == 0 ? c1_bytes : enc.c.size() - c1_bytes);
        for (int flip = 0; flip < FLIPS_PER_REGION; ++flip) {
          size_t bit = flip == 0 ? 0 : flip == 1 ? bits - 1 : rng.below(static_cast<uint32_t>(bits));
          Bytes bad = enc.c;
          bad[base + bit / 8] ^= static_cast<uint8_t>(1u << (bit % 8));

          dhk::DecapsTrace bad_trace;
          Bytes k_reject = dhk::mlkem_decaps(pset, kp.dk, bad, &bad_trace);
          Bytes ossl_reject;
          TB_CHECK(ossl_decaps(own, bad, ossl_reject) && ossl_reject == k_reject,
                   "implicit rejection differs from OpenSSL, set %d region %d bit %zu", pset, region, bit);
          TB_CHECK(k_reject == bad_trace.K_bar && k_reject != enc.K, "rejection key, set %d", pset);
          check_trace(pset, kp.dk, bad, bad_trace, false);

          // with m' unchanged only the flipped coefficient's lane fails
          if (bad_trace.m_prime == m) {
            int width = region == 0 ? p.du : p.dv;
            size_t lane = (region == 0 ? 0 : size_t(k) * N) + bit / width;
            long failing = std::count(bad_trace.lane_match.begin(), bad_trace.lane_match.end(), false);
            TB_CHECK(failing == 1 && !bad_trace.lane_match[lane], "lane %zu of %ld failing, set %d", lane, failing,
                     pset);
          }
        }
      }
    }
    EVP_PKEY_free(peer);
    EVP_PKEY_free(own);
    EVP_PKEY_free(ossl_key);
  }
}

// SAMPLING LIMIT
void check_sample_ntt() {
  // A block holds 56 triples, so one block can never give 256 values.
  uint8_t rho[32];
  for (auto& b : rho) b = static_cast<uint8_t>(rng.next());
  Poly one_block;
  Poly five_blocks;
  TB_CHECK(!dhk::sample_ntt(rho, 0, 0, one_block, 1), "SampleNTT finished within one block");
  TB_CHECK(dhk::sample_ntt(rho, 0, 0, five_blocks, 5), "SampleNTT needed more than five blocks");
  TB_CHECK(std::all_of(five_blocks.begin(), five_blocks.end(), [](uint16_t x) { return x < Q; }),
           "SampleNTT value at or above q");
}

}  // namespace

int main() {
  check_hashes();
  check_ntt();
  check_compress();
  check_lane();
  check_encoding();
  check_trivium();
  check_sample_ntt();
  for (int pset = 0; pset < 3; ++pset) check_kem(pset);
  return tb::finish("test_model_kat", tb_checks);
}
