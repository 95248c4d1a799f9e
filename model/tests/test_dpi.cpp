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
int npa_model_axi_write_at(void* m, long long cycle, int addr, int data, int strb);
int npa_model_axi_read_at(void* m, long long cycle, int addr, int* data);
void npa_model_strobe_at(void* m, long long cycle, const int* adc, const int* ovr);
void npa_model_commit_at(void* m, long long cycle);
void npa_model_swap_at(void* m, long long cycle);
int npa_model_post_norm(int sample, int wsum, int norm_shift, int norm);
int npa_model_recip(int wsum);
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
  CHECK_EQ(npa_model_axi_read(m, 0x00C, &data), 0);
  CHECK_EQ(data, 0x205F);
  CHECK_EQ(npa_model_axi_read(m, 0x120, &data), 2);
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

  for (int k = 0; k < 95 + 64 + 95 - 1 + 8; k++) npa_model_strobe(m, adc.data(), ovr.data());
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

// Cycles cross as 64-bit values, past the range of an int.
void test_timed() {
  void* m = npa_model_new(16, 4, 1, 12, 256, 32);
  CHECK(m != nullptr);
  if (m == nullptr) return;
  const long long base = 5000000000LL;
  std::vector<int> adc(128, 0);
  std::vector<int> ovr(128, 0);
  int data = 0;
  adc[2] = 100;
  CHECK_EQ(npa_model_axi_write_at(m, base, NPA_GAIN_TRIM(2), 0x8000, 0xF), 0);
  CHECK_EQ(npa_model_axi_write_at(m, base + 4, NPA_CMD, NPA_CMD_COMMIT, 0xF), 0);
  CHECK_EQ(npa_model_axi_write_at(m, base + 4, NPA_GAIN_TRIM(16), 0, 0xF), 2);
  CHECK_EQ(npa_model_axi_read_at(m, base + 5, NPA_STATUS, &data), 0);
  CHECK_EQ(data & static_cast<int>(NPA_STATUS_COMMIT_PENDING), static_cast<int>(NPA_STATUS_COMMIT_PENDING));
  npa_model_strobe_at(m, base + 7, adc.data(), ovr.data());
  npa_model_commit_at(m, base + 7);
  ovr[9] = 1;
  npa_model_strobe_at(m, base + 11, adc.data(), ovr.data());
  CHECK_EQ(npa_model_axi_write_at(m, base + 10, NPA_OVR_CH(0), 1 << 9, 0xF), 0);
  CHECK_EQ(npa_model_axi_read_at(m, base + 12, NPA_OVR_CH(0), &data), 0);
  CHECK_EQ(data, 1 << 9);
  CHECK_EQ(npa_model_axi_read_at(m, base + 7, NPA_IRQ_STATUS, &data), 0);
  CHECK_EQ(data & static_cast<int>(NPA_IRQ_COMMIT), static_cast<int>(NPA_IRQ_COMMIT));
  CHECK_EQ(npa_model_axi_read_at(m, base + 6, NPA_IRQ_STATUS, &data), 0);
  CHECK_EQ(data & static_cast<int>(NPA_IRQ_COMMIT), 0);
  CHECK_EQ(npa_model_axi_write_at(m, base + 20, NPA_SWEEP_NEXT, NPA_SWEEP(0, 1, 0, 1), 0xF), 0);
  CHECK_EQ(npa_model_axi_write_at(m, base + 24, NPA_CMD, NPA_CMD_SWAP, 0xF), 0);
  npa_model_swap_at(m, base + 26);
  CHECK_EQ(npa_model_axi_read_at(m, base + 27, NPA_SWEEP_ACTIVE, &data), 0);
  CHECK_EQ(data, static_cast<int>(NPA_SWEEP(0, 1, 0, 1)));
  npa_model_free(m);
}

// The sample crosses as a 22-bit two's complement value in the low bits.
void test_post_norm() {
  CHECK_EQ(npa_model_post_norm(1000, 1024, 6, 1), 64000);
  CHECK_EQ(npa_model_post_norm(-1000, 1024, 6, 1), -64000);
  CHECK_EQ(npa_model_post_norm(-1000, 1024, 6, 0), -1000);
  CHECK_EQ(npa_model_post_norm(0x3FFC18, 1024, 6, 1), -64000);
  CHECK_EQ(npa_model_post_norm(123, 0, 2, 1), 0);
  CHECK_EQ(npa_model_post_norm(-16, 1, 7, 1), -(1 << 21));
  CHECK_EQ(npa_model_post_norm(4000, 1023 | (1 << 17), 6, 1), 256250);
  CHECK_EQ(npa_model_recip(0), 0);
  CHECK_EQ(npa_model_recip(1023), 32800);
  CHECK_EQ(npa_model_recip((1 << 17) - 1), 32768);
}

}  // namespace

int main() {
  test_new();
  test_shot();
  test_timed();
  test_post_norm();
  return check::finish("test_dpi");
}
