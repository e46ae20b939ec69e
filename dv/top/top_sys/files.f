-f dv/top/top_small/files.f
