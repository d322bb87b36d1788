rtl/pbr_hash_pkg.sv
rtl/pbr_pkg.sv
rtl/pbr_chan_if.sv
rtl/pbr_cfg_if.sv
rtl/pbr_control_write_if.sv
rtl/pbr_control_event_if.sv
rtl/pbr_control_command_if.sv
rtl/pbr_pair_if.sv
rtl/pbr_eb2.sv
rtl/pbr_fifo.sv
rtl/pbr_ram_1r1w.sv
rtl/pbr_ram_flops.sv
rtl/pbr_sync.sv
rtl/pbr_ingress.sv
rtl/pbr_report_ingest.sv
rtl/pbr_mass_cancel.sv
rtl/pbr_sequencer.sv
rtl/pbr_symbol_pkg.sv
rtl/pbr_symbol_stash.sv
rtl/pbr_cuckoo_inserter.sv
rtl/pbr_symbol_resolver.sv
rtl/pbr_mult_pipe.sv
rtl/pbr_divisibility.sv
rtl/pbr_reference.sv
rtl/pbr_static_check.sv
rtl/pbr_stage_pipe.sv
rtl/pbr_pair_pkg.sv
rtl/pbr_stp_level_update.sv
rtl/pbr_stp_levels.sv
rtl/pbr_pair_table.sv
rtl/pbr_exposure.sv
rtl/pbr_throttle.sv
rtl/pbr_hierarchy_level.sv
rtl/pbr_hierarchy.sv
rtl/pbr_book_pkg.sv
rtl/pbr_book_free_list.sv
rtl/pbr_lifecycle.sv
rtl/pbr_csa_tree.sv
rtl/pbr_csa_mult.sv
rtl/pbr_prefix_adder.sv
rtl/pbr_book_probe.sv
rtl/pbr_order_book.sv
rtl/pbr_verdict.sv
rtl/pbr_commit_group.sv
rtl/pbr_response.sv
rtl/pbr_audit.sv
rtl/pbr_egress_arbiter.sv
rtl/pbr_egress_port.sv
rtl/pbr_egress.sv
rtl/pbr_counter_bank.sv
rtl/pbr_control_regs.sv
rtl/pbr_control_events.sv
rtl/pbr_control_commands.sv
rtl/pbr_control.sv
rtl/pbr_top.sv
