// ---------------------------------------------------------------------------
// tmg_err_bind.sv : checker bind of the error unit
// ---------------------------------------------------------------------------
bind tmg_err tmg_err_chk u_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .store_ecc_valid         (store_ecc_valid),
    .store_ecc_uncorrectable (store_ecc_uncorrectable),
    .store_ecc_engine        (store_ecc_engine),
    .cache_ecc_valid         (cache_ecc_valid),
    .cache_ecc_uncorrectable (cache_ecc_uncorrectable),
    .internal_err_pulse      (internal_err_pulse),
    .wdog_pulse              (wdog_pulse),
    .clear_corr_pulse        (clear_corr_pulse),
    .clear_uncorr_pulse      (clear_uncorr_pulse),
    .clear_first_pulse       (clear_first_pulse),
    .clear_internal_pulse    (clear_internal_pulse),
    .clear_wdog_pulse        (clear_wdog_pulse),
    .ecc_inject              (ecc_inject),
    .inject_clear_pulse      (inject_clear_pulse),
    .store_inject_arm        (store_inject_arm),
    .cache_inject_arm        (cache_inject_arm),
    .store_inject_taken_pulse(store_inject_taken_pulse),
    .cache_inject_taken_pulse(cache_inject_taken_pulse),
    .ecc_corr_count          (ecc_corr_count),
    .ecc_uncorr_count        (ecc_uncorr_count),
    .ecc_first               (ecc_first),
    .internal_err_count      (internal_err_count),
    .wdog_count              (wdog_count),
    .event_pulse             (event_pulse)
);
