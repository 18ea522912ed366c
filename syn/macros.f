+define+IDS_ASAP7_MACROS
-f rtl/ids.f
syn/ids_ram_macros.v
