Kecskemet-LRP design
====================

The block is split into accumulation, which must take every event the TDC front end delivers, and
processing, which works on the other bank of each lane while the next frame accumulates. Everything runs
on one 333 MHz clock with one synchronous reset.

.. code-block:: text

    TDC lanes x16 --> ingest and sanitizer --> burst FIFO x16 --> histogram accumulator (16 lanes x 2 banks)
    shot strobe  --> shot tracker                                  | idle bank read and clear
                        |                                          v
                        +--> frame sequencer --> pixel engine 0, pixel engine 1
                                  |              (pass 1: pile-up correction, floor, threshold)
                                  |              (pass 2: filter, echo finder, ranked list, range)
                                  v                     | candidates          | raw words
    APB <--> register file   frame token queue --> weather classifier     snapshot packer --> snapshot
               | irq                                    v
                                           record formatter --> output FIFO --> record stream

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - modules
     - job
   * - ingest and sanitizer
     - ``kl_ingest``, ``kl_ingest_lane``, ``kl_shot_track``, ``kl_burst_fifo``
     - parity, window, hot lane, overrun, FIFO drops; shot IDs, frame open and close
   * - histogram accumulator
     - ``kl_hist``, ``kl_hist_lane``
     - two banks per lane, three-stage read-modify-write with forwarding, clear after reset, idle-bank
       read and clear
   * - frame sequencer
     - ``kl_frame_seq``, ``kl_token_queue``
     - bank states, frame contexts, token queue, pixel jobs
   * - ambient estimator and pile-up correction
     - ``kl_engine``, ``kl_pass1``, ``kl_coates``, ``kl_floor``, ``kl_isqrt``
     - pass 1 of each pixel engine
   * - matched filter and echo finder
     - ``kl_pass2``, ``kl_echo_filter``, ``kl_echo_detect``, ``kl_cand_list``, ``kl_divider``,
       ``kl_range``
     - pass 2 of each pixel engine
   * - weather classifier
     - ``kl_weather``, ``kl_cand_store``, ``kl_fog_rain``, ``kl_slot_select``
     - fog layers, rain persistence, keep guard, slots
   * - record formatter
     - ``kl_record``, ``kl_out_fifo``, ``kl_snapshot``
     - records, output FIFO, snapshot packer
   * - register file
     - ``kl_regs``
     - APB4, shadow parameters, statistics, interrupts

Units talk through the interfaces in ``rtl/core``, and ``kl_top`` has flat ports only. Memories sit
behind ``kl_ram_1r1w`` and ``kl_ram_1rw``, which hold a flop array up to 4,096 bits and tile the ASAP7
fake macros above that. Assertions live in bound checker modules in ``rtl/chk``.

The ports, registers, record layout and every fixed-point step are in the interface specification.
