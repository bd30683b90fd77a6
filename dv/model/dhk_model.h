// Transaction-level reference model of ML-KEM (FIPS 203) and of the engine's public rules.
#pragma once

#include <array>
#include <cstddef>
#include <cstdint>
#include <vector>

namespace dhk {

using Bytes = std::vector<uint8_t>;

constexpr int Q = 3329;
constexpr int N = 256;

using Poly = std::array<uint16_t, N>;
using PolyVec = std::vector<Poly>;

// PARAMETER SETS (0 = ML-KEM-512, 1 = ML-KEM-768, 2 = ML-KEM-1024)
struct Params {
  int k;
  int eta1;
  int eta2;
  int du;
  int dv;
  size_t ek_bytes;
  size_t dk_bytes;
  size_t ct_bytes;
};
Params params(int pset);

// KECCAK
void keccak_f1600(uint64_t state[25]);
Bytes sha3_256(const Bytes& in);
Bytes sha3_512(const Bytes& in);
Bytes shake128(const Bytes& in, size_t out_bytes);
Bytes shake256(const Bytes& in, size_t out_bytes);

// ARITHMETIC
uint16_t mod_q(int64_t x);
uint16_t compress(uint16_t x, int d);
uint16_t decompress(uint16_t y, int d);
Poly ntt(const Poly& f);
Poly intt(const Poly& f_hat);
Poly basemul(const Poly& f_hat, const Poly& g_hat);
Poly poly_add(const Poly& a, const Poly& b);
Poly poly_sub(const Poly& a, const Poly& b);
extern const uint16_t ZETAS[128];  // zeta^BitRev7(i) mod q

// ENCODING
Bytes byte_encode(const Poly& f, int d);
Poly byte_decode(const Bytes& in, int d);  // d = 12 reduces each value mod q

// SAMPLING
// Squeezes SHAKE128(rho || j || i) in blocks of 168 bytes. Returns false when
// 256 values are not found within max_blocks blocks.
bool sample_ntt(const uint8_t rho[32], uint8_t j, uint8_t i, Poly& out, int max_blocks = 5);
Poly sample_cbd(const Bytes& prf_out, int eta);
Bytes prf(int eta, const uint8_t seed[32], uint8_t nonce);

// K-PKE AND ML-KEM, with the intermediates the harness checks
struct KeyPair {
  Bytes ek;
  Bytes dk;
};
struct KeyGenTrace {
  Bytes rho;            // first half of G(d || k)
  Bytes sigma;          // second half
  std::vector<PolyVec> a_hat_rows;  // a_hat_rows[i][j] = A_hat[i][j]
  PolyVec s;            // CBD samples, nonces 0 to k - 1
  PolyVec e;            // CBD samples, nonces k to 2k - 1
  PolyVec s_hat;
  PolyVec e_hat;
  PolyVec as_hat;       // A_hat o s_hat, row by row, before e_hat is added
  PolyVec t_hat;
};
KeyPair mlkem_keygen(int pset, const uint8_t d[32], const uint8_t z[32], KeyGenTrace* trace = nullptr);

struct EncapsResult {
  Bytes c;
  Bytes K;  // 32 bytes
};

struct EncapsTrace {
  Bytes h;              // H(ek)
  Bytes K;              // first half of G(m || h)
  Bytes r;              // second half of G(m || h)
  PolyVec t_hat;        // ByteDecode_12 of the ek
  std::vector<PolyVec> a_hat_rows;
  PolyVec r_vec;        // CBD samples of r before the NTT
  PolyVec r_hat;
  PolyVec e1;
  Poly e2;
  Poly mu;              // Decompress_1(m)
  PolyVec u;            // before Compress
  Poly v;               // before Compress
};
EncapsResult mlkem_encaps(int pset, const Bytes& ek, const uint8_t m[32], EncapsTrace* trace = nullptr);

struct DecapsTrace {
  PolyVec u;            // Decompress_du of c1
  Poly v;               // Decompress_dv of c2
  PolyVec u_hat;        // NTT(u)
  Poly w;               // v - INTT(s_hat^T o u_hat)
  Bytes m_prime;        // 32 bytes
  Bytes K_prime;        // first half of G(m' || h)
  Bytes r;              // second half of G(m' || h)
  PolyVec r_vec;        // CBD samples of r before the NTT
  PolyVec r_hat;
  PolyVec e1;
  Poly e2;
  std::vector<PolyVec> a_hat_rows;  // a_hat_rows[i][j] = A_hat[i][j]
  PolyVec u_prime;      // before Compress
  Poly v_prime;         // before Compress
  std::vector<bool> lane_match;  // Compress_du(u'), then Compress_dv(v'), against c, k*256 + 256 entries
  Bytes K_bar;          // J(z || c)
  bool match;
  Bytes K;
};
Bytes mlkem_decaps(int pset, const Bytes& dk, const Bytes& c, DecapsTrace* trace = nullptr);

// Check of ek as in FIPS 203 section 7.2: every decoded coefficient below q.
bool ek_modulus_ok(int pset, const Bytes& ek);
// Check of dk as in FIPS 203 section 7.3: H(ek) stored in dk equals the hash of its ek.
bool dk_hash_ok(int pset, const Bytes& dk);

// LANE RULE
// Outcome of the comparison lane for one coefficient: Compress_d(x) == c, d in {1, 4, 5, 10, 11}.
bool lane_match(uint16_t x, uint16_t c, int d);

// TRIVIUM (eSTREAM specification). Key bit i is K_(i+1), IV bit i is IV_(i+1),
// keystream bit i of a word is z_(t+i), with the 1152 warm-up rounds done in init.
class Trivium {
 public:
  void init(const std::array<uint8_t, 10>& key, const std::array<uint8_t, 10>& iv);
  uint64_t next64();
  bool next_bit();

 private:
  std::array<uint8_t, 288> s_{};
};

}  // namespace dhk
