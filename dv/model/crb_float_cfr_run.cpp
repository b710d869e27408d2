#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>
#include <vector>

#include "crb_float_cfr.h"

namespace {

std::vector<double> parse_list(const char *text) {
  std::vector<double> values;
  const char *cursor = text;
  while (*cursor) {
    char *end = nullptr;
    values.push_back(std::strtod(cursor, &end));
    if (end == cursor) break;
    cursor = (*end == ',') ? end + 1 : end;
  }
  return values;
}

void usage() {
  std::fprintf(stderr,
               "usage: crb_float_cfr_run --in FILE --out FILE --pulse FILE --thresh T1,T2,T3 "
               "[--window W] [--generators G]\n");
  std::exit(2);
}

}  // namespace

int main(int argc, char **argv) {
  const char *in_path = nullptr;
  const char *out_path = nullptr;
  const char *pulse_path = nullptr;
  std::vector<double> thresholds;
  int window = 8;
  int generators = 8;

  for (int a = 1; a + 1 < argc; a += 2) {
    const std::string key = argv[a];
    if (key == "--in") in_path = argv[a + 1];
    else if (key == "--out") out_path = argv[a + 1];
    else if (key == "--pulse") pulse_path = argv[a + 1];
    else if (key == "--thresh") thresholds = parse_list(argv[a + 1]);
    else if (key == "--window") window = std::atoi(argv[a + 1]);
    else if (key == "--generators") generators = std::atoi(argv[a + 1]);
    else usage();
  }
  if (!in_path || !out_path || !pulse_path || thresholds.empty()) usage();

  FILE *file = std::fopen(in_path, "rb");
  if (!file) {
    std::perror(in_path);
    return 1;
  }
  std::vector<int16_t> raw;
  int16_t pair[2];
  while (std::fread(pair, sizeof(int16_t), 2, file) == 2) {
    raw.push_back(pair[0]);
    raw.push_back(pair[1]);
  }
  std::fclose(file);

  std::vector<crb::cplx> signal(raw.size() / 2);
  for (size_t n = 0; n < signal.size(); ++n) signal[n] = crb::cplx(raw[2 * n], raw[2 * n + 1]);

  // threshold and pulse both in lsb units of the samples
  const std::vector<crb::cplx> pulse = crb::read_pulse_words(pulse_path);
  std::printf("{\"stages\": [");
  for (size_t s = 0; s < thresholds.size(); ++s) {
    crb::FloatCfrStage stage;
    stage.set_threshold(thresholds[s]);
    stage.set_window(window);
    stage.set_generators(generators);
    stage.set_pulse(pulse);
    stage.set_clip(s + 1 == thresholds.size());
    signal = stage.run(signal);
    const crb::FloatCfrStats &stats = stage.stats();
    std::printf("%s{\"detected\": %lld, \"allocated\": %lld, \"dropped\": %lld, \"clipped\": %lld}",
                s ? ", " : "", stats.detected, stats.allocated, stats.dropped, stats.clipped);
  }
  std::printf("]}\n");

  file = std::fopen(out_path, "wb");
  if (!file) {
    std::perror(out_path);
    return 1;
  }
  long long saturated = 0;
  for (const crb::cplx &value : signal) {
    int16_t out[2];
    const double parts[2] = {value.real(), value.imag()};
    for (int p = 0; p < 2; ++p) {
      double rounded = std::floor(parts[p] + 0.5);
      if (rounded > 32767 || rounded < -32768) ++saturated;
      rounded = std::fmin(32767.0, std::fmax(-32768.0, rounded));
      out[p] = int16_t(rounded);
    }
    std::fwrite(out, sizeof(int16_t), 2, file);
  }
  std::fclose(file);
  if (saturated) std::fprintf(stderr, "crb_float_cfr_run: %lld values saturated\n", saturated);
  return 0;
}
