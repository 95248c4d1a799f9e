#include <vector>

#include "check.h"
#include "npa_regs.h"

extern "C" {
void* npa_model_new(int nch, int cps, int nbeam, int adc_w, int dly_depth, int nlaw);
void npa_model_free(void* m);
void npa_model_reset(void* m);
int npa_model_axi_write(void* m, int addr, int data, int strb);
int npa_model_axi_read(void* m, int addr, int* data);
void npa_model_strobe(void* m, const int* adc, const int* ovr);
int npa_model_fire(void* m);
void npa_model_abort(void* m);
void npa_model_sync(void* m);
int npa_model_rec_avail(void* m, int beam);
int npa_model_rec_pop(void* m, int beam, long long* tdata, int* tuser, int* tlast);
int npa_model_gate_avail(void* m, int beam);
int npa_model_gate_pop(void* m, int beam, long long* tdata, int* tuser, int* tlast);
int npa_model_fire_times(void* m, int ch, int* start, int* width);
}

namespace {

void test_new() {
  CHECK(npa_model_new(15, 4, 4, 12, 1024, 256) == nullptr);
  CHECK(npa_model_new(64, 4, 5, 12, 1024, 256) == nullptr);
  CHECK(npa_model_new(64, 4, 4, 17, 1024, 256) == nullptr);
  CHECK(npa_model_new(64, 4, 4, 12, 1000, 256) == nullptr);
  CHECK(npa_model_new(64, 4, 4, 12, 1024, 16) == nullptr);
  CHECK(npa_model_new(64, 9, 4, 12, 1024, 256) == nullptr);
}

void test_shot() {
  void* m = npa_model_new(16, 2, 2, 10, 256, 32);
  CHECK(m != nullptr);
  if (m == nullptr) return;
  int data = 0;
  CHECK_EQ(npa_model_axi_read(m, NPA_ID, &data), 0);
  CHECK_EQ(static_cast<unsigned>(data), NPA_ID_VALUE);
  CHECK_EQ(npa_model_axi_read(m, 0x00C, &data), 2);
  CHECK_EQ(npa_model_axi_write(m, NPA_LAW_TXAP(0, 3), NPA_TXAP(7, 1, 1023), 0xF), 0);
  CHECK_EQ(npa_model_axi_write(m, NPA_LAW_TXAP(0, 3), 0, 0x1), 2);
  CHECK_EQ(npa_model_axi_write(m, NPA_SWEEP_NEXT, NPA_SWEEP(0, 1, 0, 1), 0xF), 0);
  CHECK_EQ(npa_model_axi_write(m, NPA_CMD, NPA_CMD_SWAP | NPA_CMD_ARM, 0xF), 0);

  std::vector<int> adc(128, 0);
  std::vector<int> ovr(128, 0);
  adc[3] = -512;
  npa_model_strobe(m, adc.data(), ovr.data());
  CHECK_EQ(npa_model_fire(m), 0);
  int start = 0;
  int width = 0;
  CHECK_EQ(npa_model_fire_times(m, 3, &start, &width), 1);
  CHECK_EQ(start, 9);
  CHECK_EQ(width, 8);
  CHECK_EQ(npa_model_fire_times(m, 2, &start, &width), 0);

  for (int k = 0; k < 47 + 64 + 47 - 1 + 8; k++) npa_model_strobe(m, adc.data(), ovr.data());
  CHECK_EQ(npa_model_rec_avail(m, 0), 17);
  CHECK_EQ(npa_model_gate_avail(m, 1), 8);
  CHECK_EQ(npa_model_rec_avail(m, 2), 0);

  long long tdata = 0;
  int tuser = 0;
  int tlast = 0;
  int beats = 0;
  int closing = 0;
  while (npa_model_rec_pop(m, 1, &tdata, &tuser, &tlast)) {
    beats++;
    if (tlast) {
      closing++;
      CHECK_EQ(tdata, 64LL);
      CHECK_EQ(tuser, 0x401);
    }
  }
  CHECK_EQ(beats, 17);
  CHECK_EQ(closing, 1);
  CHECK_EQ(npa_model_rec_pop(m, 1, &tdata, &tuser, &tlast), 0);
  CHECK_EQ(tdata, 0LL);
  CHECK_EQ(tlast, 0);
  CHECK_EQ(npa_model_gate_pop(m, 0, &tdata, &tuser, &tlast), 1);
  CHECK_EQ(static_cast<unsigned long long>(tdata), 64ULL << 48);
  CHECK_EQ(tuser, 0x100);
  CHECK_EQ(tlast, 0);

  npa_model_abort(m);
  CHECK_EQ(npa_model_axi_read(m, NPA_ERR, &data), 0);
  CHECK_EQ(data, 1 << 6);
  npa_model_sync(m);
  npa_model_reset(m);
  CHECK_EQ(npa_model_axi_read(m, NPA_ERR, &data), 0);
  CHECK_EQ(data, 0);
  CHECK_EQ(npa_model_gate_avail(m, 0), 0);
  CHECK_EQ(npa_model_axi_read(m, NPA_LAW_TXAP(0, 3), &data), 0);
  CHECK_EQ(data, static_cast<int>(NPA_TXAP(7, 1, 1023)));
  npa_model_free(m);
}

}  // namespace

int main() {
  test_new();
  test_shot();
  return check::finish("test_dpi");
}
