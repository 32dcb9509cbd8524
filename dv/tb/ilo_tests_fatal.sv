// Top-level tests, included into ilo_tb_top
