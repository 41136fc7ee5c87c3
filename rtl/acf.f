+incdir+include
mem/acf_ram_1r1w.v
acf_compact.v
acf_ingress.v
acf_syndrome.v
acf_ribm.v
acf_solver.v
acf_chien.v
acf_forney.v
acf_corrector.v
acf_rx.v
acf_enc_frame.v
acf_enc_parity.v
acf_enc_out.v
acf_encoder.v
acf_reg_counter.v
acf_regs.v
acf_top.v
