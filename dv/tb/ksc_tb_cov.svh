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
    bins uci_found      = {16};
    bins uci_crc_fail   = {17};
    bins pay_error      = {18};
  }

  cp_al: coverpoint al_log {
    bins al[] = {[0:4]};
  }

  // K is at least 36, so n2 of the N selection is at least 9 and N follows E alone: 128 for
  // AL1, 256 for AL2 and 512 from AL4 up. N = 32 and 64 never occur for a DCI.
  cp_n: coverpoint n_log {
    bins n[] = {[7:9]};
    illegal_bins below_128 = {5, 6};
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

  // The crosses are coverpoints of a combined value, because Verilator ignores bin selections
  // in crosses. Aggregation level and mode as 4 x al_log + mode.
  x_al_mode: coverpoint 4 * al_log + mode iff (mode < 3) {
    bins al1_puncture   = {1};
    bins al1_shorten    = {2};
    bins al2_puncture   = {5};
    bins al2_shorten    = {6};
    bins al4_puncture   = {9};
    bins al8_repeat     = {12};
    bins al16_repeat    = {16};

    // N is 128, 256 and 512 for AL1, AL2 and AL4, always above E
    illegal_bins repeat_below_al8 = {0, 4, 8};

    // At AL4, K / E <= 164 / 432 < 7 / 16, so it always punctures
    illegal_bins al4_shorten = {10};

    // At AL8 and AL16, E is 864 or 1728, above N = 512, so they always repeat
    illegal_bins rate_match_above_al4 = {13, 14, 17, 18};
  }

  // Code and cancel as 8 x code + cancel
  x_code_cancel: coverpoint 8 * code + cancel {
    bins dci_found            = {8};
    bins no_dci               = {16};
    bins crc_early_stop       = {24};
    bins gate_reject          = {32};
    bins mib_found            = {40};
    bins mib_crc_fail         = {48};
    bins deadline_deadline    = {65};
    bins deadline_both        = {67};
    bins underrun_deadline    = {73};
    bins underrun_both        = {75};
    bins underrun_truncation  = {76};
    bins aborted_abort        = {82};
    bins aborted_both         = {83};
    bins aborted_truncation   = {84};
    bins truncated            = {92};
    bins bus_error            = {96};
    bins bad_descriptor       = {104};
    bins bad_descriptor_abort = {106};
    bins stale_slot           = {112};
    bins stale_slot_abort     = {114};
    bins unsupported          = {120};
    bins unsupported_abort    = {122};
    bins uci_found            = {128};
    bins uci_crc_fail         = {136};
    bins pay_error            = {144};

    // A decoded code under a deadline or an abort means that its record was handed off in the
    // cycles before the cancel reached it. The scoreboard accepts that race where it happens,
    // but no test can aim at those cycles, so these values are not counted.
    ignore_bins decode_race = {[9:11], [17:19], [25:27], [33:35], [41:43], [49:51]};

    // A decode needs its region covered, which rules out a truncation that left it uncovered
    illegal_bins decode_truncation = {12, 20, 28, 36, 44, 52};

    // Each cancel code needs its own cancel. A truncation is sampled as the cancel only when
    // it left the candidate uncovered, which a DEADLINE record never is.
    illegal_bins deadline_without = {64, 66, 68};
    illegal_bins underrun_without = {72, 74};
    illegal_bins aborted_without  = {80, 81};
    illegal_bins truncated_other  = {[88:91]};

    // A read error is final on arrival and is sampled without a cancel
    illegal_bins bus_error_cancel = {[97:100]};

    // Checks 3 to 6 of the descriptor checks come before the deadline and truncation checks
    // and are final, so only an abort can follow them
    illegal_bins check_then_cancel = {105, 107, 108, 113, 115, 116, 121, 123, 124};
  }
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
    bins uci_two_segments   = {15};
    bins uci_filler         = {16};
    bins payload_slot       = {17};
    bins payload_error      = {18};
    bins uci_cancel_after_0 = {19};
    bins reset_mid_payload  = {20};
    bins l16_deadline_mid   = {21};
    bins l16_abort_mid      = {22};
    bins l16_reset_mid      = {23};
    bins list_pair_split    = {24};
    bins l16_uci_segments   = {25};
    bins l16_after_cancel   = {26};
    bins uci_overload       = {27};
  }
endgroup

// List size of a returned descriptor against its type, aggregation level and result code.
// list is the LIST field, 0 for L = 8, 1 for L = 16, 2 and 3 invalid.
covergroup ksc_tb_cg_list with function sample (int list, int dtype, int al_log, int code, int cancel);
  option.per_instance = 1;

  cp_list: coverpoint list {
    bins l8      = {0};
    bins l16     = {1};
    bins invalid = {2, 3};
  }

  // 4 x list + type
  x_list_type: coverpoint 4 * list + dtype iff (dtype < 3) {
    bins l8_dci       = {0};
    bins l8_pbch      = {1};
    bins l8_uci       = {2};
    bins l16_dci      = {4};
    bins l16_pbch     = {5};
    bins l16_uci      = {6};
    bins list2_dci    = {8};
    bins list2_pbch   = {9};
    bins list2_uci    = {10};
    bins list3_dci    = {12};
    bins list3_pbch   = {13};
    bins list3_uci    = {14};
  }

  // 8 x list + log2 of the aggregation level, DCI only
  x_list_al: coverpoint 8 * list + al_log iff (dtype == 0 && al_log <= 4) {
    bins l8_al[]  = {[0:4]};
    bins l16_al[] = {[8:12]};
  }

  // 32 x list + code, for the two valid list sizes
  x_list_code: coverpoint 32 * list + code iff (list < 2) {
    bins l8_dci_found       = {1};
    bins l8_no_dci          = {2};
    bins l8_crc_early_stop  = {3};
    bins l8_gate_reject     = {4};
    bins l8_mib_found       = {5};
    bins l8_deadline        = {8};
    bins l8_aborted         = {10};
    bins l8_uci_found       = {16};
    bins l16_dci_found      = {33};
    bins l16_no_dci         = {34};
    bins l16_crc_early_stop = {35};
    bins l16_gate_reject    = {36};
    bins l16_mib_found      = {37};
    bins l16_mib_crc_fail   = {38};
    bins l16_deadline       = {40};
    bins l16_underrun       = {41};
    bins l16_aborted        = {42};
    bins l16_truncated      = {43};
    bins l16_stale_slot     = {46};
    bins l16_uci_found      = {48};
    bins l16_uci_crc_fail   = {49};
  }

  // An invalid LIST fails check 3, so only BAD_DESCRIPTOR, or ABORTED by check 2, can follow
  x_invalid_code: coverpoint code iff (list >= 2) {
    bins bad_descriptor = {13};
    bins aborted        = {10};
    illegal_bins decoded = {[1:6], [16:18]};
  }

  // A cancel that meets an L = 16 candidate, as 8 x list + cancel
  x_list_cancel: coverpoint 8 * list + cancel iff (list < 2) {
    bins l16_none     = {8};
    bins l16_deadline = {9};
    bins l16_abort    = {10};
  }
endgroup
