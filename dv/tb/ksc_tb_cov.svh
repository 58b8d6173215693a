// ----------------------------------------------------------------------------
// ksc_tb_cov.svh : functional cover points of the top-level tests
// ----------------------------------------------------------------------------

// cancel: 0 none, 1 deadline, 2 abort, 3 deadline and abort, 4 truncation
// mode: 0 repetition, 1 puncturing, 2 shortening, 3 not a DCI decode
covergroup ksc_tb_cg_record with function sample (int code, int al_log, int n_log, int mode,
                                                 int group_size, int cancel);
  option.per_instance = 1;

  cp_code: coverpoint code {
    bins dci_found      = {1};
    bins no_dci         = {2};
    bins crc_early_stop = {3};
    bins gate_reject    = {4};
    bins mib_found      = {5};
    bins mib_crc_fail   = {6};
    bins deadline       = {8};
    bins underrun       = {9};
    bins aborted        = {10};
    bins truncated      = {11};
    bins bus_error      = {12};
    bins bad_descriptor = {13};
    bins stale_slot     = {14};
    bins unsupported    = {15};
  }

  cp_al: coverpoint al_log {
    bins al[] = {[0:4]};
  }

  cp_n: coverpoint n_log {
    bins n[] = {[5:9]};
  }

  cp_mode: coverpoint mode {
    bins repetition = {0};
    bins puncture   = {1};
    bins shorten    = {2};
  }

  cp_group: coverpoint group_size {
    bins single = {1};
    bins pair   = {2};
    bins many   = {[3:64]};
  }

  cp_cancel: coverpoint cancel {
    bins none       = {0};
    bins deadline   = {1};
    bins abort      = {2};
    bins both       = {3};
    bins truncation = {4};
  }

  x_al_mode: cross cp_al, cp_mode;
  x_code_cancel: cross cp_code, cp_cancel;
endgroup

covergroup ksc_tb_cg_event with function sample (int kind);
  option.per_instance = 1;

  cp_kind: coverpoint kind {
    bins reset_mid_packet   = {1};
    bins reset_mid_burst    = {2};
    bins apb_after_reset    = {3};
    bins rec_write_error    = {4};
    bins same_entry_twice   = {5};
    bins desc_read_error    = {6};
    bins ring_full_stall    = {7};
    bins host_reuse         = {8};
    bins abort_done         = {9};
    bins slot_done          = {10};
    bins stream_drop        = {11};
    bins stream_overrun     = {12};
    bins stream_trunc       = {13};
    bins out_of_order_read  = {14};
  }
endgroup
