// =============================================================================
// zb_gate_recrem.sv : reset path of PDK flops under Verilator
// =============================================================================

// The $recrem checks of the cell models are ignored in Verilator, which
// leaves the delayed reset inside the cell undriven and the flop held in
// reset. Each bound instance connects it straight to the reset pin. Icarus
// drives it itself and does not read this file.
module zb_gate_recrem (
    input  logic reset_bi,
    output logic reset_bo
);

  assign reset_bo = reset_bi;

endmodule

// flops and latches with an asynchronous reset
bind sg13g2_dfrbp_1 zb_gate_recrem u_recrem (
    .reset_bi(RESET_B),
    .reset_bo(delayed_RESET_B)
);
bind sg13g2_dfrbp_2 zb_gate_recrem u_recrem (
    .reset_bi(RESET_B),
    .reset_bo(delayed_RESET_B)
);
bind sg13g2_dfrbpq_1 zb_gate_recrem u_recrem (
    .reset_bi(RESET_B),
    .reset_bo(delayed_RESET_B)
);
bind sg13g2_dfrbpq_2 zb_gate_recrem u_recrem (
    .reset_bi(RESET_B),
    .reset_bo(delayed_RESET_B)
);
bind sg13g2_sdfrbp_1 zb_gate_recrem u_recrem (
    .reset_bi(RESET_B),
    .reset_bo(delayed_RESET_B)
);
bind sg13g2_sdfrbp_2 zb_gate_recrem u_recrem (
    .reset_bi(RESET_B),
    .reset_bo(delayed_RESET_B)
);
bind sg13g2_sdfrbpq_1 zb_gate_recrem u_recrem (
    .reset_bi(RESET_B),
    .reset_bo(delayed_RESET_B)
);
bind sg13g2_sdfrbpq_2 zb_gate_recrem u_recrem (
    .reset_bi(RESET_B),
    .reset_bo(delayed_RESET_B)
);
bind sg13g2_dlhr_1 zb_gate_recrem u_recrem (
    .reset_bi(RESET_B),
    .reset_bo(delayed_RESET_B)
);
bind sg13g2_dlhrq_1 zb_gate_recrem u_recrem (
    .reset_bi(RESET_B),
    .reset_bo(delayed_RESET_B)
);
bind sg13g2_dllr_1 zb_gate_recrem u_recrem (
    .reset_bi(RESET_B),
    .reset_bo(delayed_RESET_B)
);
bind sg13g2_dllrq_1 zb_gate_recrem u_recrem (
    .reset_bi(RESET_B),
    .reset_bo(delayed_RESET_B)
);
bind sg13g2_sdfbbp_1 zb_gate_recrem u_recrem (
    .reset_bi(RESET_B),
    .reset_bo(delayed_RESET_B)
);
bind sg13g2_sdfbbp_1 zb_gate_recrem u_set (
    .reset_bi(SET_B),
    .reset_bo(delayed_SET_B)
);
