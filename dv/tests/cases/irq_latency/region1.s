        .org 0x8000
region1:
        add r1, r1, r2
        j region1
