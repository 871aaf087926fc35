// Model self-checks, no simulation

#include "../model/jbf_model.h"
#include "../model/jbf_trim.h"
#include "tb_tests.h"

namespace tb {

void test_model_selftest(Env& env, const Args&) {
  std::printf("model_selftest: packet parser\n");
  env.expect(jbf::packet_selftest() == 0, "packet parser self-test failed");
  std::printf("model_selftest: receive model\n");
  env.expect(jbf::model_selftest() == 0, "receive model self-test failed");
  std::printf("model_selftest: gain trim rule\n");
  env.expect(jbf::trim_selftest() == 0, "gain trim self-test failed");
}

}  // namespace tb
