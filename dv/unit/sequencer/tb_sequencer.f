dv/unit/sequencer/tb_sequencer.sv
