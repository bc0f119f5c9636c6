rtl/esp/mcx_esp_hdr.sv
rtl/esp/mcx_esp_packer.sv
rtl/esp/mcx_esp_reader.sv
rtl/esp/mcx_esp_align.sv
rtl/esp/mcx_esp_writer.sv
rtl/esp/mcx_esp_frame.sv
rtl/lane/mcx_gcm_lane.sv
