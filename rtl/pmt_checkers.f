-f rtl/pmt_common_checkers.f
-f rtl/checkers/pmt_ing_checkers.f
-f rtl/checkers/pmt_nrm_checkers.f
-f rtl/box/pmt_box_checkers.f
-f rtl/cnd/pmt_cnd_checkers.f
-f rtl/coi/pmt_coi_checkers.f
-f rtl/checkers/pmt_mem_checkers.f
-f rtl/csr/pmt_csr_checkers.f
-f rtl/dma/pmt_dma_checkers.f
-f rtl/checkers/pmt_sb1_checkers.f
-f rtl/checkers/pmt_sb2_checkers.f
-f rtl/checkers/pmt_rob_checkers.f
