-f rtl/pmt_common.f
-f rtl/ing/pmt_ing.f
-f rtl/rob/pmt_rob.f
-f rtl/nrm/pmt_nrm.f
-f rtl/mem/pmt_mem.f
-f rtl/sb1/pmt_sb1.f
-f rtl/sb2/pmt_sb2.f
-f rtl/box/pmt_box.f
-f rtl/cnd/pmt_cnd.f
-f rtl/csr/pmt_csr.f
-f rtl/coi/pmt_coi.f
-f rtl/dma/pmt_dma.f
rtl/top/pmt_top.sv
