#include "check.h"

int main() {
  test_numeric();
  test_gemm();
  test_vector();
  test_optimizer();
  test_dma();
  test_top();
  test_hazard();

  std::printf("model: %d passed, %d failed\n", check::passes, check::failures);
  return check::failures == 0 && check::passes > 0 ? 0 : 1;
}
