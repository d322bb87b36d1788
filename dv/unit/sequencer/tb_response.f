dv/unit/sequencer/tb_response.sv
