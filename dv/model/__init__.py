# Hronov-EME reference model package
