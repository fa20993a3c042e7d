-f rtl/kl.f
