rtl/esp/mcx_esp_hdr.sv
rtl/esp/mcx_esp_packer.sv
rtl/esp/mcx_esp_reader.sv
rtl/esp/mcx_esp_align.sv
rtl/esp/mcx_esp_cells.sv
rtl/esp/mcx_esp_finish_bank.sv
rtl/esp/mcx_esp_finish.sv
rtl/esp/mcx_esp_patch.sv
rtl/esp/mcx_esp_icv_place.sv
rtl/esp/mcx_esp_writer.sv
rtl/esp/mcx_esp_frame.sv
rtl/lane/mcx_gcm_lane.sv
