// DPI-C imports of the Trelleborg-AE reference model (the C contract of the model's header).
// Included inside tb_top; array sizes follow the build.

import "DPI-C" function void trl_model_reset(input int num_modules);
import "DPI-C" function void trl_model_fc(
  input int xing,
  input int code
);
import "DPI-C" function void trl_model_fc_offphase(
  input int xing,
  input int phase,
  input int code
);
import "DPI-C" function int trl_model_restart_due(
  output int xing,
  output int phase
);
import "DPI-C" function void trl_model_input(
  input int xing,
  input int module_idx,
  input int codes[NUM_CELLS],
  input int valid_mask
);
import "DPI-C" function int trl_model_reg_write(
  input int xing,
  input int phase,
  input int addr,
  input int unsigned data
);
import "DPI-C" function int trl_model_reg_read(
  input int xing,
  input int phase,
  input int addr,
  output int unsigned rdata
);
import "DPI-C" function void trl_model_bank_load(
  input int bank,
  input int unsigned data[CTX_IMAGE_WORDS]
);
import "DPI-C" function void trl_model_bank_flip(
  input int xing,
  input int bank,
  input int word,
  input longint unsigned mask39
);
import "DPI-C" function void trl_model_module_state(
  input int xing,
  input int module_idx,
  input int quarantined,
  input int sel_staging
);
import "DPI-C" function int trl_model_frame(
  input int xing,
  output int unsigned words[LINK_WORDS]
);
import "DPI-C" function void trl_model_latents(
  input int xing,
  input int module_idx,
  output int latents[NUM_LATENTS],
  output real reals[NUM_LATENTS]
);
import "DPI-C" function void trl_model_grants(
  input int xing,
  output int length[NUM_MODULES],
  output int overloaded[NUM_MODULES],
  output int granted[NUM_MODULES]
);
import "DPI-C" function void trl_model_deficits(
  input int xing,
  output int deficit[NUM_MODULES]
);
import "DPI-C" function void trl_model_i2c_event(
  input int xing,
  input int phase,
  input int slack,
  input int code,
  input int addr
);
import "DPI-C" function int trl_model_secded_check(input int unsigned data);
import "DPI-C" function int unsigned trl_model_image_crc(input int unsigned data[CTX_IMAGE_WORDS]);
import "DPI-C" function void trl_model_bank_load_at(
  input int xing,
  input int phase,
  input int bank,
  input int unsigned data[CTX_IMAGE_WORDS]
);
import "DPI-C" function void trl_model_commit_target(
  input int xing,
  input int module_idx
);
import "DPI-C" function void trl_model_bank_flip_at(
  input int xing,
  input int phase,
  input int bank,
  input int word,
  input longint unsigned mask39
);
import "DPI-C" function void trl_model_bank_flip_unlocked(
  input int bank,
  input int word,
  input longint unsigned mask39
);
import "DPI-C" function int unsigned trl_model_read_care(
  input int xing,
  input int phase,
  input int addr
);
import "DPI-C" function int trl_model_write_settled(
  input int xing,
  input int phase,
  input int addr,
  input int unsigned data
);
import "DPI-C" function void trl_model_frame_info(
  input int xing,
  input int module_idx,
  output int info[4]
);
import "DPI-C" function int unsigned trl_model_ctx_status_at(input int step);
import "DPI-C" function int trl_model_last_swap(output int module_idx);
import "DPI-C" function void trl_model_commit_force(
  input int xing,
  input int phase,
  input int state
);
import "DPI-C" function void trl_model_phase_restart(
  input int xing,
  input int phase
);
import "DPI-C" function void trl_model_train_force(
  input int xing,
  input int phase,
  input int left
);
import "DPI-C" function void trl_model_voter_mismatch(
  input int xing,
  input int phase
);
import "DPI-C" function void trl_model_phase_upset(
  input int xing,
  input int phase,
  input int value
);
