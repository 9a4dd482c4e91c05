/* Testbench queries of the reference model's state */
#include "mel_model_int.h"

int mel_tb_epoch_lanes(int epoch_num) {
  const mel_epoch *epoch = mel_model_epoch_by_num(epoch_num);
  return epoch ? epoch->cfg.lanes_m1 + 1 : -1;
}
