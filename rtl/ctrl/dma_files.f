rtl/ctrl/msv_dma_pkg.sv
rtl/ctrl/msv_dma_fifo.sv
rtl/ctrl/msv_dma_pfq.sv
rtl/ctrl/msv_dma_rd.sv
rtl/ctrl/msv_dma_wsched.sv
rtl/ctrl/msv_dma_wr.sv
rtl/ctrl/msv_dma.sv
rtl/ctrl/msv_xbuf.sv
