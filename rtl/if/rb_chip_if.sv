interface rb_chip_if;
  import rb_pkg::*;

  // chip window request
  logic                             req_valid;
  logic                             req_ready;
  logic        [          CH_W-1:0] req_ch;
  logic        [        SLOT_W-1:0] req_pilot_slot;
  logic        [        SLOT_W-1:0] req_data_slot;
  logic                             req_data_en;
  logic        [    CHIP_IDX_W-1:0] req_start;
  logic        [  CHIP_BEATS_W-1:0] req_beats;
  lfsr_state_t                      req_pilot_lfsr;
  lfsr_state_t                      req_data_lfsr;
  logic        [    CHIP_IDX_W-1:0] req_capture;
  logic        [     SEC_IDX_W-1:0] req_pilot_sec_base;
  logic        [     SEC_LEN_W-1:0] req_pilot_sec_len;
  logic        [     SEC_IDX_W-1:0] req_pilot_sec_idx;
  logic        [     SEC_IDX_W-1:0] req_data_sec_base;
  logic        [     SEC_LEN_W-1:0] req_data_sec_len;
  logic        [     SEC_IDX_W-1:0] req_data_sec_idx;

  // response beats in order, never stalled by the lane
  logic                             beat_valid;
  logic                             beat_last;
  logic        [     CHIP_BEAT-1:0] beat_pilot;
  logic        [     CHIP_BEAT-1:0] beat_data;

  // neighbouring secondary chips, first beat
  logic        [SEC_NEIGHBOURS-1:0] sec_pilot;
  logic        [SEC_NEIGHBOURS-1:0] sec_data;

  // LFSR capture, last beat
  lfsr_state_t                      next_pilot_lfsr;
  lfsr_state_t                      next_data_lfsr;

  modport lane(
      output req_valid,
      output req_ch,
      output req_pilot_slot,
      output req_data_slot,
      output req_data_en,
      output req_start,
      output req_beats,
      output req_pilot_lfsr,
      output req_data_lfsr,
      output req_capture,
      output req_pilot_sec_base,
      output req_pilot_sec_len,
      output req_pilot_sec_idx,
      output req_data_sec_base,
      output req_data_sec_len,
      output req_data_sec_idx,
      input req_ready,
      input beat_valid,
      input beat_last,
      input beat_pilot,
      input beat_data,
      input sec_pilot,
      input sec_data,
      input next_pilot_lfsr,
      input next_data_lfsr
  );
  modport code(
      input req_valid,
      input req_ch,
      input req_pilot_slot,
      input req_data_slot,
      input req_data_en,
      input req_start,
      input req_beats,
      input req_pilot_lfsr,
      input req_data_lfsr,
      input req_capture,
      input req_pilot_sec_base,
      input req_pilot_sec_len,
      input req_pilot_sec_idx,
      input req_data_sec_base,
      input req_data_sec_len,
      input req_data_sec_idx,
      output req_ready,
      output beat_valid,
      output beat_last,
      output beat_pilot,
      output beat_data,
      output sec_pilot,
      output sec_data,
      output next_pilot_lfsr,
      output next_data_lfsr
  );
endinterface
