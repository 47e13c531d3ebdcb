-y dv/macros
-f dv/tb/files.f
