#include <cstdint>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "../top_bench.h"
#include "../top_enables.h"
#include "../top_keys.h"
#include "../top_probe.h"
#include "../top_software.h"

namespace {

using namespace top;

constexpr uint32_t DK_BASE = 0x00100000;
constexpr uint32_t EK_BASE = 0x00180000;
constexpr uint32_t CT_BASE = 0x00200000;
constexpr uint32_t OUT_BASE = 0x00280000;
constexpr uint32_t K_BASE = 0x00300000;
constexpr uint64_t WATCHDOG = 2000000;
constexpr uint32_t IMPORT_SLOT = 0;
constexpr uint32_t KEYGEN_SLOT = 1;

const char* const SET_NAMES[3] = {"512", "768", "1024"};
const char* const PROGRAMS[5] = {"import", "decaps", "encaps", "keygen", "zeroize"};

std::vector<std::string> planned_cases() {
  std::vector<std::string> names = {"sweep"};
  for (const char* set : SET_NAMES) {
    for (const char* program : PROGRAMS) names.push_back(std::string(program) + "_" + set);
  }
  return names;
}

}  // namespace

TOP_TEST(top_enables) {
  Bench bench("top_enables", argc, argv, WATCHDOG);
  long& tb_checks = bench.tb_checks;
  Software sw(bench);
  std::mt19937_64 rng(bench.seed());
  bench.plan(planned_cases());

  Signals signals(bench.context());
  EnableMeter meter(signals);
  TB_CHECK(meter.found(), "dhk_seq ports for the enable counts not found:%s", meter.missing().c_str());
  bool counting = false;
  bench.monitors.push_back([&] {
    if (counting && bench.top->i_rst_n) meter.step();
  });

  // One job from idle, counted from doorbell to interrupt
  auto run_counted = [&](const Descriptor& desc, const char* program, int pset) {
    meter.clear();
    counting = true;
    JobResult result = sw.run(desc);
    counting = false;
    meter.close();
    TB_CHECK(result.completed && result.record.status == DHK_ST_OK, "%s set %d: status %s", program, pset,
             status_name(result.record.status));
    std::printf("%s set %d: %lu cycles from doorbell to interrupt\n", program, pset, (unsigned long)result.cycles);
    print_enables("enabled:", meter);
    check_enables(meter, program, pset, tb_checks, program);
    return result;
  };

  // RESET AND SWEEP
  bench.begin_case("sweep");
  sw.power_up();
  TB_CHECK(bench.read(DHK_REG_ID) == DHK_ID_VALUE, "ID register");
  sw.configure();

  for (int pset = 0; pset < 3; ++pset) {
    const char* set = SET_NAMES[pset];
    uint16_t tag = uint16_t(0x5000 + 0x100 * pset);
    const ModelKey key = model_key(pset, 0xE7AB1E00u + uint64_t(pset));

    bench.begin_case(std::string("import_") + set);
    bench.mem->write_bytes(DK_BASE, key.pair.dk);
    Descriptor import;
    import.opcode = DHK_OP_IMPORT;
    import.pset = uint32_t(pset);
    import.slot = IMPORT_SLOT;
    import.tag = tag++;
    import.in_addr = DK_BASE;
    run_counted(import, "IMPORT", pset);

    // The K of DECAPS is checked as well, since the job only counts if it ran through.
    bench.begin_case(std::string("decaps_") + set);
    Bytes m = random_bytes(rng, 32);
    dhk::EncapsResult sent = dhk::mlkem_encaps(pset, key.pair.ek, m.data());
    bench.mem->write_bytes(CT_BASE, sent.c);
    Descriptor decaps;
    decaps.opcode = DHK_OP_DECAPS;
    decaps.pset = uint32_t(pset);
    decaps.slot = IMPORT_SLOT;
    decaps.tag = tag++;
    decaps.in_addr = CT_BASE;
    decaps.key_addr = K_BASE;
    run_counted(decaps, "DECAPS", pset);
    TB_CHECK(bench.mem->read_bytes(K_BASE, 32) == sent.K, "DECAPS set %d: K differs from the model", pset);

    bench.begin_case(std::string("encaps_") + set);
    bench.mem->write_bytes(EK_BASE, key.pair.ek);
    Descriptor encaps;
    encaps.opcode = DHK_OP_ENCAPS;
    encaps.pset = uint32_t(pset);
    encaps.tag = tag++;
    encaps.in_addr = EK_BASE;
    encaps.out_addr = OUT_BASE;
    encaps.key_addr = K_BASE + 0x100;
    run_counted(encaps, "ENCAPS", pset);

    bench.begin_case(std::string("keygen_") + set);
    Descriptor keygen;
    keygen.opcode = DHK_OP_KEYGEN;
    keygen.pset = uint32_t(pset);
    keygen.slot = KEYGEN_SLOT;
    keygen.tag = tag++;
    keygen.out_addr = OUT_BASE + 0x4000;
    run_counted(keygen, "KEYGEN", pset);
    TB_CHECK(sw.slot_valid() & (1u << KEYGEN_SLOT), "KEYGEN set %d: slot %u not valid", pset, KEYGEN_SLOT);

    bench.begin_case(std::string("zeroize_") + set);
    Descriptor zeroize;
    zeroize.opcode = DHK_OP_ZEROIZE;
    zeroize.pset = uint32_t(pset);
    zeroize.slot = KEYGEN_SLOT;
    zeroize.tag = tag++;
    run_counted(zeroize, "ZEROIZE", pset);
    TB_CHECK(!(sw.slot_valid() & (1u << KEYGEN_SLOT)), "ZEROIZE set %d: slot %u still valid", pset, KEYGEN_SLOT);
  }

  return bench.finish();
}
