-f dv/unit/cls_model/files.f
