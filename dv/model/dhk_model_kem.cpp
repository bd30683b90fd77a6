#include <stdexcept>

#include "dhk_model.h"

namespace dhk {

Params params(int pset) {
  switch (pset) {
    case 0: return {2, 3, 2, 10, 4, 800, 1632, 768};
    case 1: return {3, 2, 2, 10, 4, 1184, 2400, 1088};
    case 2: return {4, 2, 2, 11, 5, 1568, 3168, 1568};
    default: throw std::invalid_argument("parameter set");
  }
}

// SAMPLING
bool sample_ntt(const uint8_t rho[32], uint8_t j, uint8_t i, Poly& out, int max_blocks) {
  Bytes seed(rho, rho + 32);
  seed.push_back(j);
  seed.push_back(i);
  Bytes stream = shake128(seed, size_t(168) * max_blocks);

  int count = 0;
  for (size_t pos = 0; pos + 3 <= stream.size() && count < N; pos += 3) {
    uint16_t d1 = stream[pos] | ((stream[pos + 1] & 0x0f) << 8);
    uint16_t d2 = (stream[pos + 1] >> 4) | (stream[pos + 2] << 4);
    if (d1 < Q) out[count++] = d1;
    if (d2 < Q && count < N) out[count++] = d2;
  }
  return count == N;
}

Poly sample_cbd(const Bytes& prf_out, int eta) {
  if (prf_out.size() != size_t(64 * eta)) throw std::invalid_argument("sample_cbd length");
  auto bit = [&prf_out](size_t n) { return (prf_out[n / 8] >> (n % 8)) & 1; };
  Poly f{};
  for (int i = 0; i < N; ++i) {
    int x = 0;
    int y = 0;
    for (int j = 0; j < eta; ++j) {
      x += bit(2 * i * eta + j);
      y += bit(2 * i * eta + eta + j);
    }
    f[i] = mod_q(x - y);
  }
  return f;
}

Bytes prf(int eta, const uint8_t seed[32], uint8_t nonce) {
  Bytes in(seed, seed + 32);
  in.push_back(nonce);
  return shake256(in, 64 * eta);
}

namespace {

Bytes concat(const Bytes& a, const Bytes& b) {
  Bytes r = a;
  r.insert(r.end(), b.begin(), b.end());
  return r;
}

Bytes slice(const Bytes& in, size_t offset, size_t length) {
  if (offset + length > in.size()) throw std::invalid_argument("slice past end");
  return Bytes(in.begin() + offset, in.begin() + offset + length);
}

// A_hat[i][j] = SampleNTT(rho || j || i)
std::vector<PolyVec> expand_a(int k, const uint8_t rho[32]) {
  std::vector<PolyVec> a(k, PolyVec(k));
  for (int i = 0; i < k; ++i) {
    for (int j = 0; j < k; ++j) {
      // Five blocks fail with probability below 2^-250; keep squeezing rather
      // than abort so that the model always has an answer.
      if (!sample_ntt(rho, uint8_t(j), uint8_t(i), a[i][j], 5)) {
        sample_ntt(rho, uint8_t(j), uint8_t(i), a[i][j], 64);
      }
    }
  }
  return a;
}

Poly decode_message(const Bytes& m) {
  Poly bits = byte_decode(m, 1);
  Poly mu;
  for (int n = 0; n < N; ++n) mu[n] = decompress(bits[n], 1);
  return mu;
}

struct EncryptIntermediates {
  PolyVec r_vec;
  PolyVec r_hat;
  PolyVec e1;
  Poly e2;
  std::vector<PolyVec> a_hat;
  PolyVec u;  // before Compress
  Poly v;
  Bytes c;
};

EncryptIntermediates kpke_encrypt(const Params& p, const Bytes& ek, const Bytes& m, const Bytes& r) {
  const int k = p.k;
  EncryptIntermediates out;

  PolyVec t_hat(k);
  for (int i = 0; i < k; ++i) t_hat[i] = byte_decode(slice(ek, 384 * i, 384), 12);
  const uint8_t* rho = ek.data() + 384 * k;
  out.a_hat = expand_a(k, rho);

  // SAMPLE r, e1, e2
  uint8_t nonce = 0;
  out.r_vec.resize(k);
  out.e1.resize(k);
  for (int i = 0; i < k; ++i) out.r_vec[i] = sample_cbd(prf(p.eta1, r.data(), nonce++), p.eta1);
  for (int i = 0; i < k; ++i) out.e1[i] = sample_cbd(prf(p.eta2, r.data(), nonce++), p.eta2);
  out.e2 = sample_cbd(prf(p.eta2, r.data(), nonce), p.eta2);

  out.r_hat.resize(k);
  for (int i = 0; i < k; ++i) out.r_hat[i] = ntt(out.r_vec[i]);

  // u = INTT(A_hat^T o r_hat) + e1
  out.u.resize(k);
  for (int i = 0; i < k; ++i) {
    Poly acc{};
    for (int j = 0; j < k; ++j) acc = poly_add(acc, basemul(out.a_hat[j][i], out.r_hat[j]));
    out.u[i] = poly_add(intt(acc), out.e1[i]);
  }

  // v = INTT(t_hat^T o r_hat) + e2 + mu
  Poly acc{};
  for (int j = 0; j < k; ++j) acc = poly_add(acc, basemul(t_hat[j], out.r_hat[j]));
  out.v = poly_add(poly_add(intt(acc), out.e2), decode_message(m));

  // COMPRESS AND ENCODE
  for (int i = 0; i < k; ++i) {
    Poly cu;
    for (int n = 0; n < N; ++n) cu[n] = compress(out.u[i][n], p.du);
    Bytes enc = byte_encode(cu, p.du);
    out.c.insert(out.c.end(), enc.begin(), enc.end());
  }
  Poly cv;
  for (int n = 0; n < N; ++n) cv[n] = compress(out.v[n], p.dv);
  Bytes enc = byte_encode(cv, p.dv);
  out.c.insert(out.c.end(), enc.begin(), enc.end());
  return out;
}

}  // namespace

// ML-KEM
KeyPair mlkem_keygen(int pset, const uint8_t d[32], const uint8_t z[32], KeyGenTrace* trace) {
  const Params p = params(pset);
  const int k = p.k;
  KeyGenTrace local;
  KeyGenTrace& t = trace != nullptr ? *trace : local;
  t = KeyGenTrace{};

  Bytes seed(d, d + 32);
  seed.push_back(uint8_t(k));
  Bytes g = sha3_512(seed);
  t.rho = slice(g, 0, 32);
  t.sigma = slice(g, 32, 32);

  t.a_hat_rows = expand_a(k, t.rho.data());
  uint8_t nonce = 0;
  t.s.resize(k);
  t.e.resize(k);
  for (int i = 0; i < k; ++i) t.s[i] = sample_cbd(prf(p.eta1, t.sigma.data(), nonce++), p.eta1);
  for (int i = 0; i < k; ++i) t.e[i] = sample_cbd(prf(p.eta1, t.sigma.data(), nonce++), p.eta1);
  t.s_hat.resize(k);
  t.e_hat.resize(k);
  for (int i = 0; i < k; ++i) t.s_hat[i] = ntt(t.s[i]);
  for (int i = 0; i < k; ++i) t.e_hat[i] = ntt(t.e[i]);

  KeyPair kp;
  Bytes dk_pke;
  t.as_hat.resize(k);
  t.t_hat.resize(k);
  for (int i = 0; i < k; ++i) {
    Poly acc{};
    for (int j = 0; j < k; ++j) acc = poly_add(acc, basemul(t.a_hat_rows[i][j], t.s_hat[j]));
    t.as_hat[i] = acc;
    t.t_hat[i] = poly_add(acc, t.e_hat[i]);
    Bytes t_enc = byte_encode(t.t_hat[i], 12);
    kp.ek.insert(kp.ek.end(), t_enc.begin(), t_enc.end());
    Bytes s_enc = byte_encode(t.s_hat[i], 12);
    dk_pke.insert(dk_pke.end(), s_enc.begin(), s_enc.end());
  }
  kp.ek.insert(kp.ek.end(), t.rho.begin(), t.rho.end());

  kp.dk = concat(concat(dk_pke, kp.ek), sha3_256(kp.ek));
  kp.dk.insert(kp.dk.end(), z, z + 32);
  return kp;
}

EncapsResult mlkem_encaps(int pset, const Bytes& ek, const uint8_t m[32], EncapsTrace* trace) {
  const Params p = params(pset);
  if (ek.size() != p.ek_bytes) throw std::invalid_argument("ek length");
  EncapsTrace local;
  EncapsTrace& t = trace != nullptr ? *trace : local;
  t = EncapsTrace{};

  Bytes msg(m, m + 32);
  t.h = sha3_256(ek);
  Bytes g = sha3_512(concat(msg, t.h));
  t.K = slice(g, 0, 32);
  t.r = slice(g, 32, 32);

  EncryptIntermediates e = kpke_encrypt(p, ek, msg, t.r);
  t.t_hat.resize(p.k);
  for (int i = 0; i < p.k; ++i) t.t_hat[i] = byte_decode(slice(ek, 384 * i, 384), 12);
  t.a_hat_rows = e.a_hat;
  t.r_vec = e.r_vec;
  t.r_hat = e.r_hat;
  t.e1 = e.e1;
  t.e2 = e.e2;
  t.mu = decode_message(msg);
  t.u = e.u;
  t.v = e.v;

  EncapsResult res;
  res.K = t.K;
  res.c = e.c;
  return res;
}

Bytes mlkem_decaps(int pset, const Bytes& dk, const Bytes& c, DecapsTrace* trace) {
  const Params p = params(pset);
  const int k = p.k;
  if (dk.size() != p.dk_bytes || c.size() != p.ct_bytes) {
    throw std::invalid_argument("dk or c length");
  }
  DecapsTrace local;
  DecapsTrace& t = trace != nullptr ? *trace : local;
  t = DecapsTrace{};

  const Bytes dk_pke = slice(dk, 0, 384 * k);
  const Bytes ek = slice(dk, 384 * k, 384 * k + 32);
  const Bytes h = slice(dk, 768 * k + 32, 32);
  const Bytes z = slice(dk, 768 * k + 64, 32);

  // DECRYPT
  const size_t c1_poly_bytes = 32 * p.du;
  PolyVec c_u(k);
  t.u.resize(k);
  t.u_hat.resize(k);
  for (int i = 0; i < k; ++i) {
    c_u[i] = byte_decode(slice(c, c1_poly_bytes * i, c1_poly_bytes), p.du);
    for (int n = 0; n < N; ++n) t.u[i][n] = decompress(c_u[i][n], p.du);
    t.u_hat[i] = ntt(t.u[i]);
  }
  Poly c_v = byte_decode(slice(c, c1_poly_bytes * k, 32 * p.dv), p.dv);
  for (int n = 0; n < N; ++n) t.v[n] = decompress(c_v[n], p.dv);

  Poly acc{};
  for (int i = 0; i < k; ++i) {
    acc = poly_add(acc, basemul(byte_decode(slice(dk_pke, 384 * i, 384), 12), t.u_hat[i]));
  }
  t.w = poly_sub(t.v, intt(acc));
  Poly m_bits;
  for (int n = 0; n < N; ++n) m_bits[n] = compress(t.w[n], 1);
  t.m_prime = byte_encode(m_bits, 1);

  // G(m' || h) AND J(z || c)
  Bytes g = sha3_512(concat(t.m_prime, h));
  t.K_prime = slice(g, 0, 32);
  t.r = slice(g, 32, 32);
  t.K_bar = shake256(concat(z, c), 32);

  // RE-ENCRYPT
  EncryptIntermediates e = kpke_encrypt(p, ek, t.m_prime, t.r);
  t.r_vec = e.r_vec;
  t.r_hat = e.r_hat;
  t.e1 = e.e1;
  t.e2 = e.e2;
  t.a_hat_rows = e.a_hat;
  t.u_prime = e.u;
  t.v_prime = e.v;

  // COMPARISON LANE
  t.lane_match.reserve(size_t(k) * N + N);
  for (int i = 0; i < k; ++i) {
    for (int n = 0; n < N; ++n) t.lane_match.push_back(lane_match(t.u_prime[i][n], c_u[i][n], p.du));
  }
  for (int n = 0; n < N; ++n) t.lane_match.push_back(lane_match(t.v_prime[n], c_v[n], p.dv));

  t.match = e.c == c;
  t.K = t.match ? t.K_prime : t.K_bar;
  return t.K;
}

bool ek_modulus_ok(int pset, const Bytes& ek) {
  const Params p = params(pset);
  if (ek.size() != p.ek_bytes) return false;
  for (int i = 0; i < p.k; ++i) {
    Bytes part = slice(ek, 384 * i, 384);
    if (byte_encode(byte_decode(part, 12), 12) != part) return false;
  }
  return true;
}

bool dk_hash_ok(int pset, const Bytes& dk) {
  const Params p = params(pset);
  if (dk.size() != p.dk_bytes) return false;
  const size_t ek_offset = 384 * p.k;
  return sha3_256(slice(dk, ek_offset, p.ek_bytes)) == slice(dk, ek_offset + p.ek_bytes, 32);
}

}  // namespace dhk
