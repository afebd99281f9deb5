// Claim order of the auxiliary readout, bound in the top level.
bind ulm_top ulm_aux_claim_checker u_aux_claim_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .rdo_start (rdo.start),
    .rdo_tag   (rdo.tag),
    .claim     (fill.claim),
    .claim_tag (fill.claim_tag),
    .ardo_valid(ardo.valid),
    .ardo_tag  (ardo.tag)
);
