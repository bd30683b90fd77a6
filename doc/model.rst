Reference model
===============

The reference model is a plain C++17 implementation of ML-KEM as FIPS 203 defines it, together with the few public rules of the engine that the testbenches need. It is written from the standard and knows nothing of shares, banks or schedules. Every unit and top-level test takes its expected values from it, and OpenSSL checks the model in turn.

The API is ``dv/model/dhk_model.h`` in namespace ``dhk``. The sources are split by topic:

.. list-table::
   :header-rows: 1

   * - file
     - contents
   * - ``dhk_model_keccak.cpp``
     - Keccak-f[1600], SHA3-256, SHA3-512, SHAKE128, SHAKE256
   * - ``dhk_model_poly.cpp``
     - reduction, Compress and Decompress, NTT, inverse NTT, base multiplication, add and subtract, ByteEncode and ByteDecode, the lane rule
   * - ``dhk_model_kem.cpp``
     - parameter sets, SampleNTT, CBD sampling, PRF, K-PKE and ML-KEM key generation, encapsulation and decapsulation, the ek and dk checks
   * - ``dhk_model_trivium.cpp``
     - Trivium

The Makefile links every ``dv/model/*.cpp`` that does not start with ``test_`` into each unit testbench, so a testbench only includes the header.

Coverage of FIPS 203
--------------------

We model the internal algorithms (ML-KEM.KeyGen_internal, Encaps_internal and Decaps_internal) with the seeds d, z and m passed in, because the engine draws them from its own entropy source. Key generation hashes d with the byte k appended, as in the final standard. All values are canonical residues in [0, q).

``sample_ntt`` squeezes SHAKE128 in whole blocks of 168 bytes and reports failure when ``max_blocks`` blocks do not give 256 values. The engine squeezes a fixed five blocks, so a test can ask the model whether a given rho and index pair would end a job with XOF_LIMIT. Inside key generation and encapsulation the model keeps squeezing past five blocks rather than stopping, so it always has an answer.

``ek_modulus_ok`` is the check of section 7.2 (every coefficient of ek decodes below q). ``dk_hash_ok`` is the hash check of section 7.3 (H(ek) stored in dk equals the hash of the ek inside it).

Decapsulation intermediates
---------------------------

``mlkem_decaps`` fills an optional ``DecapsTrace``. The fields follow the order in which the engine computes them, so the top-level harness can compare the recombined shares at each unit boundary.

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - ``u``, ``v``
     - Decompress of c1 and c2 (what dhk_dma loads into the banks)
   * - ``u_hat``
     - NTT(u)
   * - ``w``
     - v - INTT(s-hat^T o u-hat)
   * - ``m_prime``
     - ByteEncode_1(Compress_1(w)), 32 bytes
   * - ``K_prime``, ``r``
     - the two halves of G(m' || h)
   * - ``K_bar``
     - J(z || c), the implicit-rejection key
   * - ``a_hat_rows``
     - ``a_hat_rows[i][j]`` is A-hat[i][j] = SampleNTT(rho || j || i)
   * - ``r_vec``, ``r_hat``
     - the CBD samples of r before and after the NTT
   * - ``e1``, ``e2``
     - the error samples, nonces k to 2k
   * - ``u_prime``, ``v_prime``
     - the re-encrypted u' and v' before Compress
   * - ``lane_match``
     - k x 256 + 256 entries, first Compress_du(u') against c1, then Compress_dv(v') against c2
   * - ``match``, ``K``
     - the outcome of the comparison and the returned key

``match`` is computed from the whole re-encrypted ciphertext, and the KAT test checks that it is true exactly when every ``lane_match`` entry is true. ``lane_match(x, c, d)`` is the rule the comparison lane and the decode lane must implement, Compress_d(x) = c, for d of 1, 4, 5, 10 and 11.

Key generation and encapsulation intermediates
----------------------------------------------

``mlkem_keygen`` and ``mlkem_encaps`` take an optional ``KeyGenTrace`` or ``EncapsTrace`` in the same way. The top-level tests compare these values with the recombined shares on the unit ports and in the polynomial banks.

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - ``KeyGenTrace::rho``, ``sigma``
     - the two halves of G(d || k)
   * - ``KeyGenTrace::s``, ``e``
     - the CBD samples before the NTT, nonces 0 to k - 1 and k to 2k - 1
   * - ``KeyGenTrace::s_hat``, ``e_hat``
     - their NTTs
   * - ``KeyGenTrace::as_hat``, ``t_hat``
     - row i of A-hat o s-hat, and the same row plus e-hat_i
   * - ``KeyGenTrace::a_hat_rows``
     - A-hat[i][j] = SampleNTT(rho || j || i)
   * - ``EncapsTrace::h``, ``K``, ``r``
     - H(ek) and the two halves of G(m || H(ek))
   * - ``EncapsTrace::t_hat``
     - ByteDecode\ :sub:`12` of the ek
   * - ``EncapsTrace::r_vec``, ``r_hat``, ``e1``, ``e2``
     - the samples of K-PKE.Encrypt, as in ``DecapsTrace``
   * - ``EncapsTrace::mu``
     - Decompress\ :sub:`1` of m
   * - ``EncapsTrace::u``, ``v``
     - u and v before Compress

Trivium
-------

The model follows the eSTREAM Trivium specification with the warm-up of 4 x 288 rounds done in ``init``. Key bit i, taken little-endian (bit i % 8 of byte i / 8), loads s_(i+1), and IV bit i loads s_(i+94). Bit i of a word from ``next64`` is keystream bit z_(t+i).

Note that the published eSTREAM test vectors write the 80-bit key and IV in the opposite order. K_1 is the most significant bit of their last byte, so their 80-bit string must be reversed before it is given to the model. Their keystream bytes hold z_1 in the least significant bit, which matches ``next64``.

Validation
----------

``dv/model/test_model_kat.cpp`` checks the model against OpenSSL 3.5 through EVP and against a few independent formulations. It draws every input from a fixed SplitMix64 seed inside the program and stores no files. It is built and run with:

.. code-block:: sh

   make BUILD=build_model build_model/model/test_model_kat
   dv/run_tests.sh build_model model/test_model_kat

.. list-table::
   :header-rows: 1

   * - area
     - checked against
   * - SHA3-256, SHA3-512
     - OpenSSL, every input length 0 to 300, one byte either side of one to four rate blocks, 1,000 and 4,096 bytes
   * - SHAKE128, SHAKE256
     - OpenSSL, the same input lengths with outputs from 1 to 1,000 bytes across the rate boundaries
   * - ZETAS
     - 17^BitRev7(i) mod q, and 17 of order 256
   * - NTT
     - direct residues modulo X^2 - zeta^(2 BitRev7(i) + 1), round trips, linearity
   * - base multiplication
     - schoolbook product in Z_q[X]/(X^256 + 1) after INTT
   * - Compress, Decompress
     - exhaustive over x for d of 1, 4, 5, 10 and 11, against the rounding interval written as integers
   * - lane rule
     - exhaustive over x and c, one interval modulo q per c, the accepted sets partition [0, q)
   * - ByteEncode, ByteDecode
     - round trips for d of 1 to 12, bit order, reduction of 4095 at d = 12
   * - Trivium
     - eSTREAM Set 1 vector 0 (bytes 0 to 7), Set 6 vector 0 (bytes 0 to 7 and 65,536 to 65,543), word packing against single bits
   * - key generation
     - OpenSSL from the seed d || z, ek and dk byte for byte, four keys per parameter set
   * - encapsulation
     - OpenSSL with a fixed m, c and K byte for byte, two messages per key
   * - decapsulation
     - OpenSSL decapsulates the model's c to the model's K, the model returns K with m' = m
   * - implicit rejection
     - six single-bit flips in c1 and six in c2 per ciphertext (first and last bits included), OpenSSL gives the model's K-bar and the trace has ``match`` false
   * - keygen and encaps traces
     - G and the NTTs recomputed, t-hat equal to A-hat o s-hat + e-hat and to the ek, s-hat equal to the dk, CBD samples within eta, u and v compressing to c, the encaps samples and u, v equal to the re-encryption in the decaps trace of the same c
   * - trace
     - each field recomputed from the previous ones and from OpenSSL hashes, recompressed u' and v' equal c exactly on valid ciphertexts, one failing lane at the flipped coefficient when m' is unchanged
   * - ek and dk rules
     - coefficients q, q + 1, 4095 and a random value above q refused by ``ek_modulus_ok`` and by OpenSSL import, q - 1 accepted, altered H(ek) or ek refused by ``dk_hash_ok``

The test makes about 31,000 checks and runs in under a second. We also ran it against hand-made faults in the model (tie rounding in Decompress, a sign in the inverse butterfly, the domain byte in key generation, a match flag ignoring content, one warm-up round short), and each one failed it.

Use in testbenches
------------------

- Unit testbenches call the arithmetic and hash functions directly on the recombined shares of a unit's outputs. The dhk_poly testbench (``dv/unit/poly``) is an example. It keeps the content of every slot twice, once per engine as the unit document defines each command, and once as the recombined value computed from plain polynomials with ``ntt``, ``intt``, ``basemul``, ``poly_add`` and ``poly_sub``. Every store is compared with both, every share must be below q, and a share of a masked slot may match the plain value in at most three coefficients.
- The top-level harness runs ``mlkem_keygen``, ``mlkem_encaps`` and ``mlkem_decaps`` with the seeds the entropy model supplied, and compares the recombined streams with the trace.
- The entropy model and dhk_rng checks use ``Trivium`` with the same key and IV that the engine loads.
- Known-answer values come only from OpenSSL and the published Trivium vectors. Nothing in the model is derived from the RTL.
